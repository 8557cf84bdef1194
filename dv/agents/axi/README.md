# AXI4 and AXI4-Stream agents

Plain-class agents (no UVM) and protocol checkers for the AXI4 and AXI4-Stream ports of
Danube-D2D. File list: `axi_agents.f` (interfaces, connection modules, the package
`dnb_axi_agent_pkg`, the checkers).

| File | Contents |
| --- | --- |
| `dnb_axi_vif.sv`, `dnb_axis_vif.sv` | verification-side ports with clock and reset; the signal names are those of `rtl/if/dnb_axi_if` and `dnb_axis_if` |
| `dnb_axi_vif_conn_mgr.sv`, `dnb_axi_vif_conn_sub.sv` | join a `dnb_axi_vif` to a design's `dnb_axi_if` (the agent is the manager, or the subordinate) |
| `dnb_axis_vif_conn_src.sv`, `dnb_axis_vif_conn_dst.sv` | the same for streams (the agent is the source, or the sink) |
| `dnb_axi_txn.svh` | a burst: request fields, beats, responses; beat addresses and byte lanes by the AXI4 rules |
| `dnb_axi_knobs.svh` | traffic shape and timing settings |
| `dnb_axi_seq.svh` | random legal bursts: INCR in one 4 KB page, WRAP of 2/4/8/16 beats aligned to SIZE, FIXED (aligned, or unaligned at `fixed_unaligned_pct`), all sizes, unaligned starts, sparse strobes inside the lanes, IDs; exclusive reads within the exclusive-access restrictions and exclusive writes that complete a pending pair |
| `dnb_axi_mgr_driver.svh` | manager: AW/W/AR with valid gaps, W not waiting for AWREADY (optionally before AW), outstanding limit, random or held-low BREADY/RREADY, RREADY waiting for a BVALID or BREADY for an RVALID (response dependencies AXI4 allows), an exclusive write held until its read part has completed, `flush()` for a reset of its domain |
| `dnb_axi_sub_driver.svh`, `dnb_axi_mem.svh` | subordinate with a byte memory: random readies, W before AW accepted, response delay and longer stalls of some responses (`rsp_stall_pct`, `rsp_stall_max`), per-ID order with random order across IDs, R interleaving across IDs, SLVERR injection, SLVERR and DECERR address windows (`err_map`), a hold of all responses, ARREADY waiting for the last W beat of a write taken on AW; an exclusive access monitor per ID (EXOKAY or OKAY by the AXI rules, a failed exclusive write leaves memory unchanged), `local_write()` for another manager of the memory, `flush()` |
| `dnb_axi_err_map.svh` | SLVERR and DECERR address windows of a subordinate (bench configuration, also read by a reference model): a read beat in a window gets its response, a write into one gets DECERR or SLVERR and writes nothing; random placement per run |
| `dnb_axi_monitor.svh` | complete write requests, B, AR and R beats into queues; W beat counts for throughput |
| `dnb_axis_beat.svh`, `dnb_axis_seq.svh` | stream beats and random packets (TDEST, TUSER, short TLAST beats, optional unsupported TKEEP) |
| `dnb_axis_src_driver.svh`, `dnb_axis_sink_driver.svh`, `dnb_axis_monitor.svh` | stream source with valid gaps, sink with random TREADY, monitor |
| `dnb_axi_chk.sv`, `dnb_axi_vif_chk.sv` | AXI4 checker: valid low in reset, valid/payload held until ready on all channels, burst rules, WLAST, WSTRB inside each beat's byte lanes, exclusive-access restrictions, EXOKAY only for exclusive requests, exclusive write after and like its read (`EXCL_PAIR`), one response per request, RLAST and same-ID R order, nothing outstanding at the end |
| `dnb_axis_chk.sv`, `dnb_axis_vif_chk.sv` | stream checker: valid low in reset, valid/payload held, TKEEP rule (optional), the link-loss abort beat (optional) |

Timing: every driver and monitor has `cycle()` / `sample()` for one rising edge (sample the
handshakes of that edge, then drive the next values with nonblocking assignments) and `run()`
that calls it forever. An environment that needs a fixed order within a cycle (monitors, then
drivers, then scoreboards) calls `cycle()` itself from one process, as `tb_prot_env` does.

## Hooking flat ports

A top level with flat AXI ports (`dnb_d2d_top`) connects them straight to the interface's
signals; no connection module is needed:

    dnb_axi_vif #(.ID_BITS(8), .ADDR_BITS(48), .DATA_BITS(1024)) s_vif (.clk_i(aclk), .rst_ni(arst_n));
    dnb_axi_vif #(.ID_BITS(6), .ADDR_BITS(48), .DATA_BITS(1024)) m_vif (.clk_i(aclk), .rst_ni(arst_n));
    dnb_d2d_top u_dut (
      .s_axi_awid   (s_vif.aw_id),
      .s_axi_awvalid(s_vif.aw_valid),
      .s_axi_awready(s_vif.aw_ready),
      ...
      .m_axi_awid   (m_vif.aw_id),
      ...
    );
    dnb_axi_vif_chk #(.ID_BITS(8), .DATA_BITS(1024), .NAME("s_axi")) u_chk_s (.vif(s_vif));

The manager port's ID width is the tag width (`dnb_cfg_pkg::tag_bits(CFG)`). The classes are
parameterized with the same widths, e.g. `dnb_axi_mgr_driver #(8, 48, 1024)` on `s_vif` and
`dnb_axi_sub_driver #(6, 48, 1024)` on `m_vif`. Transactions hold the widest widths of any
shipped configuration (`MAX_*` in the package), so one scoreboard type serves both.

## Not covered

`dnb_axi_chk` does not check outstanding-count limits, nor that AxCACHE lets the monitor see
an exclusive access. The exclusive monitor of `dnb_axi_sub_driver` takes effect when a request
is complete at the subordinate (AR taken; AW and last W beat in), not when it is answered.
