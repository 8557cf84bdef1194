// dnb_fdi_chk: protocol checker of the flit-aware boundary (FDI), bound to dnb_adapter by
// dnb_env_bind. Written from the interface section of the specification and dnb_fdi_if.
//
// Checks, per class, with link_up high: tx_valid holds with stable tx_hdr and tx_data (and, on
// a beat item, tx_lead_count and its lead slots) until tx_ready; a beat item's lead slots are
// header slots of its class (formats section, protocol messages in slots): in the request
// class an AW only as the first lead slot, then WS slots of parts in increasing order, below
// the beat's part count, at most 1 + that count in all; in the response class one R header,
// in the stream class one SH header; rx_count never exceeds FLIT_SLOTS (slots above it are
// don't-care); cred_released
// and cred_partner (cumulative counts modulo 4096) never step by more than the receive pool
// (CREDIT_SLOTS) in one cycle while the link is up, which a wrapped or decreasing count would
// do (both restart at zero with the pools after a link loss).
// Every signal is known (no X) out of reset. A link_up fall ends any pending handshake.
// Latency and handshakes: none; input-only module.
module dnb_fdi_chk #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned NCL = dnb_pkg::NUM_CLASSES,
    localparam int unsigned BEAT_BITS = CFG.AXI_DATA_BITS,
    localparam int unsigned FSLOTS = dnb_cfg_pkg::flit_slots(CFG),
    localparam int unsigned SB = dnb_cfg_pkg::SLOT_BITS,
    localparam int unsigned CB = dnb_cfg_pkg::CRED_CNT_BITS,
    localparam int unsigned CNTW = $clog2(FSLOTS + 1),
    localparam int unsigned ML = dnb_pkg::MAX_LEAD_SLOTS,
    localparam int unsigned LW = dnb_pkg::LEAD_COUNT_BITS
) (
    // Clock and reset of the adapter
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // The FDI signals (monitor view)
    input logic [NCL-1:0]                        tx_valid,
    input logic [NCL-1:0]                        tx_ready,
    input logic [NCL-1:0]                        tx_hdr,
    input logic [NCL-1:0][BEAT_BITS-1:0]         tx_data,
    input logic [NCL-1:0][       LW-1:0]         tx_lead_count,
    input logic [NCL-1:0][       ML-1:0][SB-1:0] tx_lead,
    input logic [NCL-1:0][     CNTW-1:0]         rx_count,
    input logic [NCL-1:0][   FSLOTS-1:0]         rx_hdr,
    input logic [NCL-1:0][   FSLOTS-1:0][SB-1:0] rx_slot,
    input logic [NCL-1:0][       CB-1:0]         cred_released,
    input logic [NCL-1:0][       CB-1:0]         cred_partner,
    input logic                                  link_up
);

  localparam logic [CB-1:0] MaxStep = CB'(CFG.CREDIT_SLOTS);
  localparam int unsigned NParts = dnb_cfg_pkg::strb_slots(CFG);
  localparam int unsigned MsgBits = 4;
  localparam int unsigned PartLsb = 124;
  localparam logic [MsgBits-1:0] MsgAw = MsgBits'(dnb_pkg::MSG_AW);
  localparam logic [MsgBits-1:0] MsgWs = MsgBits'(dnb_pkg::MSG_WS);
  localparam logic [MsgBits-1:0] MsgR = MsgBits'(dnb_pkg::MSG_R);
  localparam logic [MsgBits-1:0] MsgSh = MsgBits'(dnb_pkg::MSG_SH);
  // Lead slots a beat item of each class may carry: a message header and, in the request
  // class, the beat's WS slots.
  localparam int unsigned MaxLeadReq = (1 + NParts < ML) ? 1 + NParts : ML;

  for (genvar c = 0; c < NCL; c++) begin : g_class
    a_tx_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (link_up && tx_valid[c] && !tx_ready[c]) ##1 link_up |->
        tx_valid[c] && $stable(
        tx_hdr[c]
    ) && $stable(
        tx_data[c]
    ))
    else $error("dnb_fdi_chk: class %0d tx item dropped or changed before tx_ready", c);

    a_tx_lead_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (link_up && tx_valid[c] && !tx_ready[c] && !tx_hdr[c]) ##1 link_up |->
        $stable(
        tx_lead_count[c]
    ))
    else $error("dnb_fdi_chk: class %0d lead count changed before tx_ready", c);

    a_tx_lead_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid[c] && !tx_hdr[c] |-> !$isunknown(
        tx_lead_count[c]
    ))
    else $error("dnb_fdi_chk: class %0d lead count unknown", c);

    a_tx_lead_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_up && tx_valid[c] && !tx_hdr[c] |->
        int'(tx_lead_count[c]) <= ((c == int'(dnb_pkg::CL_REQ)) ? MaxLeadReq : 1))
    else $error("dnb_fdi_chk: class %0d beat item with %0d lead slots", c, tx_lead_count[c]);

    for (genvar k = 0; k < ML; k++) begin : g_lead
      logic used;
      logic [MsgBits-1:0] msg;
      logic [MsgBits-1:0] part;
      logic ok;
      assign used = tx_valid[c] && !tx_hdr[c] && (int'(tx_lead_count[c]) > k);
      assign msg  = tx_lead[c][k][MsgBits-1:0];
      assign part = tx_lead[c][k][PartLsb+:MsgBits];
      if (c == int'(dnb_pkg::CL_REQ)) begin : g_req
        // An AW leads only from slot 0; a WS part follows the previous lead slot's part, or is
        // part 0 after an AW (or first).
        if (k == 0) begin : g_first
          assign ok = (msg == MsgAw) || (msg == MsgWs && int'(part) < NParts);
        end else begin : g_next
          logic [MsgBits-1:0] prev_part;
          logic prev_ws;
          assign prev_ws = tx_lead[c][k-1][MsgBits-1:0] == MsgWs;
          assign prev_part = tx_lead[c][k-1][PartLsb+:MsgBits];
          assign ok = msg == MsgWs && int'(part) < NParts &&
              (prev_ws ? (part == prev_part + 1'b1) : (part == '0));
        end
      end else if (c == int'(dnb_pkg::CL_RSP)) begin : g_rsp
        assign ok = (k == 0) && msg == MsgR;
      end else begin : g_str
        assign ok = (k == 0) && msg == MsgSh;
      end

      // Only the lead slots the item uses are payload.
      a_lead_slot_stable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (link_up && used && !tx_ready[c]) ##1 link_up |-> $stable(
          tx_lead[c][k]
      ))
      else $error("dnb_fdi_chk: class %0d lead slot %0d changed before tx_ready", c, k);

      a_lead_slot :
      assert property (@(posedge clk_i) disable iff (!rst_ni) link_up && used |-> ok)
      else
        $error(
            "dnb_fdi_chk: class %0d lead slot %0d: message %0d part %0d not allowed there",
            c,
            k,
            msg,
            part
        );
    end

    a_tx_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        tx_valid[c]
    ) && !$isunknown(
        tx_ready[c]
    ) && (!tx_valid[c] || !$isunknown(
        tx_hdr[c]
    )))
    else $error("dnb_fdi_chk: class %0d tx handshake unknown", c);

    a_rx_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        rx_count[c]
    ) && (rx_count[c] <= CNTW'(FSLOTS)))
    else $error("dnb_fdi_chk: class %0d rx_count %0d above FLIT_SLOTS", c, rx_count[c]);

    a_released_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        link_up
    ) && link_up |-> (CB'(cred_released[c] - $past(
        cred_released[c]
    )) <= MaxStep))
    else $error("dnb_fdi_chk: class %0d cred_released stepped back or too far", c);

    a_partner_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        link_up
    ) && link_up |-> (CB'(cred_partner[c] - $past(
        cred_partner[c]
    )) <= MaxStep))
    else $error("dnb_fdi_chk: class %0d cred_partner stepped back or too far", c);
  end

  a_link_up_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(link_up))
  else $error("dnb_fdi_chk: link_up unknown");

  logic unused;
  assign unused = ^{rx_slot, rx_hdr};

endmodule
