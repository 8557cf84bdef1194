// dnb_regs_pkg: register offsets and field positions of the Danube-D2D register map (registers
// section of the specification). sw/dnb_regs.h carries the same values for software.
// No logic, no latency.
package dnb_regs_pkg;

  localparam int unsigned REG_ADDR_BITS = 12;
  typedef logic [REG_ADDR_BITS-1:0] reg_addr_t;

  localparam reg_addr_t R_ID = 12'h000;
  localparam reg_addr_t R_CAP0 = 12'h004;
  localparam reg_addr_t R_CAP1 = 12'h008;
  localparam reg_addr_t R_CTRL = 12'h010;
  localparam reg_addr_t R_CMD = 12'h014;
  localparam reg_addr_t R_ARB = 12'h018;
  localparam reg_addr_t R_FLIT_TMR = 12'h01C;
  localparam reg_addr_t R_ACK_TMR = 12'h020;
  localparam reg_addr_t R_REPLAY = 12'h024;
  localparam reg_addr_t R_TRAIN_TMO = 12'h028;
  localparam reg_addr_t R_RELOCK = 12'h02C;
  localparam reg_addr_t R_PATTERN = 12'h030;
  localparam reg_addr_t R_SB_TMO = 12'h034;
  localparam reg_addr_t R_EQ = 12'h038;
  localparam reg_addr_t R_STATUS = 12'h040;
  localparam reg_addr_t R_OUTSTANDING = 12'h044;
  localparam reg_addr_t R_LANE_FAIL = 12'h048;
  localparam reg_addr_t R_LANE_FAIL_SEL = 12'h04C;
  localparam reg_addr_t R_LANE_SEL = 12'h050;
  localparam reg_addr_t R_LANE_ERR = 12'h054;
  localparam reg_addr_t R_INT_STATUS = 12'h060;
  localparam reg_addr_t R_INT_ENABLE = 12'h064;
  localparam reg_addr_t R_ERR_FIRST = 12'h068;
  localparam reg_addr_t R_ERR_CLR = 12'h06C;
  localparam reg_addr_t R_CNT_BASE = 12'h080;  // CNT_* at R_CNT_BASE + 4 * cnt_e
  localparam reg_addr_t R_CNT_CLR = 12'h0A0;
  localparam reg_addr_t R_RR_ADDR = 12'h0C0;
  localparam reg_addr_t R_RR_WDATA = 12'h0C4;
  localparam reg_addr_t R_RR_CMD = 12'h0C8;
  localparam reg_addr_t R_RR_STATUS = 12'h0CC;
  localparam reg_addr_t R_RR_RDATA = 12'h0D0;

  localparam logic [31:0] ID_VALUE = 32'h444E_4231;  // "DNB1"

  // INT_STATUS bits above the error codes.
  localparam int unsigned INT_LINK_UP = 16;
  localparam int unsigned INT_LINK_DOWN = 17;
  localparam int unsigned INT_RR_DONE = 18;
  localparam logic [31:0] INT_MASK = 32'h0007_7FFE;  // implemented INT_STATUS bits

  // Reset values.
  localparam logic [15:0] ARB_RESET = 16'h0333;
  localparam logic [7:0] ACK_THRESHOLD_RESET = 8'd8;
  localparam logic [15:0] ACK_TIMEOUT_RESET = 16'd64;
  localparam logic [15:0] CREDIT_TIMEOUT_RESET = 16'd64;
  localparam logic [15:0] REPLAY_TIMEOUT_RESET = 16'd2048;
  localparam logic [3:0] REPLAY_MAX_RESET = 4'd4;
  localparam logic [23:0] TRAIN_TIMEOUT_RESET = 24'd200000;
  localparam logic [23:0] RELOCK_RESET = 24'd1000;
  localparam logic [15:0] PATTERN_WORDS_RESET = 16'd256;
  localparam logic [15:0] SB_TIMEOUT_RESET = 16'd4096;

  // One register access on the link-clock side (from the APB crossing or the remote agent).
  typedef struct packed {
    reg_addr_t   addr;
    logic        write;
    logic [31:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } reg_rsp_t;

endpackage
