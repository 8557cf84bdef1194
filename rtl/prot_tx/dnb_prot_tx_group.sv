// dnb_prot_tx_group: groups consecutive beats into messages of up to MAX_GROUP_BEATS beats
// (R beats of one ID and response, or stream beats of one TDEST) for the TX bridge.
//
// Function: each beat's data goes into a data FIFO (dnb_prot_ram_fifo) as it arrives; an open
//   group collects the beats' key, per-beat user bits and end information. A beat joins the
//   open group when its key matches and the group is not sealed; a group is sealed by its
//   eighth beat or by a beat with last set. A group is closed into the descriptor FIFO when
//   a beat arrives that cannot join it, or on demand_i when no descriptor is waiting
//   (the message is sent with as many beats as are waiting, never waiting for more). At most
//   one descriptor is pushed per cycle.
// Latency: a beat accepted into an empty data FIFO is on data_o in the next cycle (its direct
//   register), behind other beats 2 cycles after it at the earliest; its group's descriptor
//   is pushed in the cycle after the beat is accepted at the earliest and is on desc_o in that
//   cycle (the descriptor FIFO falls through when empty), so a lone group's descriptor and
//   first beat appear together and leave as one item.
// Handshakes: valid/ready on the beat input, the descriptor output and the data output.
//   The descriptor FIFO holds as many descriptors as the data FIFO holds beats, so it never
//   blocks a beat the data FIFO can take.
module dnb_prot_tx_group #(
    parameter  int unsigned DATA_BITS = 1024,
    parameter  int unsigned KEY_BITS  = 8,
    parameter  int unsigned USER_BITS = 8,
    parameter  int unsigned END_BITS  = 8,
    parameter  int unsigned DEPTH     = 16,
    localparam int unsigned NBEATS    = dnb_pkg::MAX_GROUP_BEATS,
    localparam int unsigned CntBits   = $clog2(NBEATS + 1),
    localparam int unsigned DescBits  = KEY_BITS + CntBits + 1 + NBEATS * USER_BITS + END_BITS
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Beat input
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [ KEY_BITS-1:0] in_key_i,
    input  logic                 in_last_i,
    input  logic [USER_BITS-1:0] in_user_i,
    input  logic [ END_BITS-1:0] in_end_i,
    input  logic [DATA_BITS-1:0] in_data_i,
    // The message sender is idle: close the open group if no descriptor waits
    input  logic                 demand_i,
    // Descriptor output: {key, beats, last, user of beats 7..0, end of the last beat}
    output logic                 desc_valid_o,
    input  logic                 desc_ready_i,
    output logic [ DescBits-1:0] desc_o,
    // Beat data output, in arrival order
    output logic                 data_valid_o,
    input  logic                 data_ready_i,
    output logic [DATA_BITS-1:0] data_o
);

  localparam int unsigned DescDepth = DEPTH + 2;  // data FIFO capacity, RAM plus stage
  localparam int unsigned DescCountBits = $clog2(DescDepth + 1);

  logic                        open_q;
  logic                        sealed_q;
  logic [        KEY_BITS-1:0] key_q;
  logic [         CntBits-1:0] cnt_q;
  logic                        last_q;
  logic [NBEATS*USER_BITS-1:0] user_q;
  logic [        END_BITS-1:0] end_q;
  logic                        data_in_ready;
  logic                        desc_in_ready;
  logic                        desc_room;
  logic [   DescCountBits-1:0] desc_count;
  logic                        arrive;
  logic                        join_grp;
  logic                        close_now;
  logic                        push;

  // The descriptor FIFO's room from its registered count (its fall-through ready would depend
  // on the sender, whose header choice depends on the push: a combinational loop).
  assign desc_room = (desc_count != DescCountBits'(DescDepth));
  assign in_ready_o = data_in_ready && desc_room;
  assign arrive = in_valid_i && in_ready_o;
  // Demand closes only when nothing is queued, so descriptors stay long while the sender is
  // busy: that is where groups grow under backpressure.
  assign close_now = open_q && demand_i && (desc_count == '0);
  assign join_grp = arrive && open_q && !sealed_q && (in_key_i == key_q) && !close_now;
  assign push = open_q && (close_now || (arrive && !join_grp));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      sealed_q <= 1'b0;
    end else if (arrive) begin
      open_q   <= 1'b1;
      sealed_q <= in_last_i || (join_grp && (cnt_q == CntBits'(NBEATS - 1)));
    end else if (close_now) begin
      open_q   <= 1'b0;
      sealed_q <= 1'b0;
    end
  end

  // Group contents: datapath registers, loaded by an arriving beat.
  always_ff @(posedge clk_i) begin
    if (arrive) begin
      key_q  <= in_key_i;
      last_q <= in_last_i;
      end_q  <= in_end_i;
      if (join_grp) begin
        cnt_q                                           <= cnt_q + CntBits'(1);
        user_q[USER_BITS*cnt_q[CntBits-2:0]+:USER_BITS] <= in_user_i;
      end else begin
        cnt_q  <= CntBits'(1);
        user_q <= (NBEATS * USER_BITS)'(in_user_i);
      end
    end
  end

  dnb_sync_fifo #(
      .WIDTH       (DescBits),
      .DEPTH       (DescDepth),
      .FALL_THROUGH(1'b1)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (desc_in_ready),
      .in_data_i  ({key_q, cnt_q, last_q, user_q, end_q}),
      .out_valid_o(desc_valid_o),
      .out_ready_i(desc_ready_i),
      .out_data_o (desc_o),
      .count_o    (desc_count)
  );

  dnb_prot_ram_fifo #(
      .WIDTH(DATA_BITS),
      .DEPTH(DEPTH)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (arrive),
      .in_ready_o (data_in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o (data_o)
  );

endmodule
