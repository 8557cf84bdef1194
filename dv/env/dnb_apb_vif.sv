// dnb_apb_vif: verification-side APB4 port with its clock and reset, driven by dnb_apb_master
// (dnb_env_pkg). Flat design ports connect by name, e.g. .psel(vif.psel).
interface dnb_apb_vif (
    input logic clk_i,  // APB clock
    input logic rst_ni  // APB reset, active low
);
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
