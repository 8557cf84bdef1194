// dnb_apb_if: APB4 completer port (AMBA APB protocol, issue B), APB clock domain. Setup phase
// with psel high and penable low, access phase with penable high until pready.
interface dnb_apb_if #(
    parameter int unsigned ADDR_BITS = 12
);
  logic [ADDR_BITS-1:0] paddr;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         31:0] pwdata;
  logic [          3:0] pstrb;
  logic [          2:0] pprot;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;

  modport completer(
      input paddr, psel, penable, pwrite, pwdata, pstrb, pprot,
      output prdata, pready, pslverr
  );
  modport requester(
      output paddr, psel, penable, pwrite, pwdata, pstrb, pprot,
      input prdata, pready, pslverr
  );
  modport monitor(
      input paddr, psel, penable, pwrite, pwdata, pstrb, pprot, prdata, pready, pslverr
  );
endinterface
