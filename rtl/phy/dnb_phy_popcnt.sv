// dnb_phy_popcnt: pipelined population count of an N-bit vector.
//
// Function: count_o is the number of ones in bits_i, summed in groups of GROUP bits in a first
//   register stage and the group sums added in a second, so no stage adds more than GROUP
//   one-bit or ceil(N/GROUP) small terms.
// Latency: 2 cycles from bits_i to count_o; a new vector every cycle.
// Reset: synchronous, both stages to zero.
module dnb_phy_popcnt #(
    parameter  int unsigned N       = 68,
    parameter  int unsigned GROUP   = 8,
    localparam int unsigned CntBits = $clog2(N + 1)
) (
    // Clock and reset
    input  logic               clk_i,
    input  logic               rst_ni,
    // Vector and its count two cycles later
    input  logic [      N-1:0] bits_i,
    output logic [CntBits-1:0] count_o
);

  if (N < 1) begin : g_chk_n
    $error("dnb_phy_popcnt: N must be at least 1");
  end
  if (GROUP < 1) begin : g_chk_group
    $error("dnb_phy_popcnt: GROUP must be at least 1");
  end

  localparam int unsigned Groups = (N + GROUP - 1) / GROUP;
  localparam int unsigned GrpBits = $clog2(GROUP + 1);

  logic [ Groups-1:0][GrpBits-1:0] part_q;
  logic [CntBits-1:0]              count_q;

  for (genvar g = 0; g < Groups; g++) begin : g_grp
    localparam int unsigned Lo = g * GROUP;
    localparam int unsigned Hi = (Lo + GROUP > N) ? N : Lo + GROUP;
    logic [GrpBits-1:0] sum;
    always_comb begin
      sum = '0;
      for (int unsigned b = Lo; b < Hi; b++) begin
        sum = sum + GrpBits'(bits_i[b]);
      end
    end
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        part_q[g] <= '0;
      end else begin
        part_q[g] <= sum;
      end
    end
  end

  logic [CntBits-1:0] total;
  always_comb begin
    total = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      total = total + CntBits'(part_q[g]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= total;
    end
  end

  assign count_o = count_q;

endmodule
