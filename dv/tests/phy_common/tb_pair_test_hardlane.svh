// Scenario "hardlane": a whole lane fails while the link is ACTIVE and a retrain repairs it.
// +fault= selects the fault, on a lane drawn from the seed, in a direction and module drawn
// from the seed (the receiving die is r):
//  - stuck0 / stuck1: a data lane stuck at all zeros / all ones (its deskew marker is lost or
//    seen in every word). Expected: the retrain maps it out with a spare (lane repair, link
//    training section), full width at the highest rate, the lane in r's failed-lane mask.
//  - spare: an unused spare lane stuck at zero. Expected: full width at the highest rate, the
//    mask either empty or that spare (the map does not use it; only the lanes the map uses
//    must align).
//  - idlehalf: the link trains at half width (die A offers half width only) and a lane of the
//    idle upper half (logical lanes LANES/2 .. LANES-1 are not used) sticks at zero.
//    Expected: half width at the highest rate, the mask empty or that lane.
// Flow: random skew of 0..MAX_SKEW words, training, 500 chunks each way, the fault while the
// link is idle (data sent over a failing lane is lost; the adapter's replay, not tested here,
// recovers it), CTRL.RETRAIN_REQ on die A. Checked: both dies back in ACTIVE within the
// specification's 4,000 cycles of the request (performance targets, test-length timers), no
// TRAINERROR, the trained rate and width, the mask, then 2,000 random chunks each way checked
// lane-accurately. Prints 'MEASURED phy_pair hardlane_<fault>_cycles <n>'.
class tb_pair_test_hardlane #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE
) extends tb_pair_test_base #(CFG);
  function new(tb_phy_pair_env#(CFG) e);
    super.new(e);
  endfunction

  task run();
    int unsigned cycles;
    string fault = "stuck0";
    int unsigned r = pick_range(1, 0);
    int unsigned m = pick_range(M - 1, 0);
    int unsigned lane;
    bit half = 1'b0;
    bit exact = 1'b1;
    logic [PL-1:0] exp_mask = '0;
    logic [PL-1:0] got_rx;
    logic [PL-1:0] got_tx;
    void'($value$plusargs("fault=%s", fault));
    case (fault)
      "stuck0", "stuck1": lane = pick_range(CFG.LANES - 1, 0);
      "spare": begin
        lane  = pick_range(PL - 1, CFG.LANES);
        exact = 1'b0;
      end
      "idlehalf": begin
        lane = pick_range(CFG.LANES - 1, CFG.LANES / 2);
        half = 1'b1;
        exact = 1'b0;
        env.pif.ctrl[0].half_width_cap = 1'b1;
      end
      default: dnb_dv_pkg::dnb_dv_report::abort("hardlane", {"unknown fault ", fault});
    endcase
    env.ch[0].random_skew(M, PL, MAX_SKEW);
    env.ch[1].random_skew(M, PL, MAX_SKEW);
    train(cycles);
    env.check_trained(CFG.MAX_RATE, half);
    env.traffic(500);
    env.rpt.info($sformatf(
                 "fault %s: die %0d receives module %0d link lane %0d stuck", fault, r, m, lane));
    env.ch[1-r].set_stuck(m, lane, fault == "stuck1");
    repeat (20) @(posedge env.pif.lclk);
    env.retrain(0, TRAIN_MAX, cycles);
    $display("MEASURED phy_pair hardlane_%s_cycles %0d", fault, cycles);
    env.rpt.check(
        cycles <= RETRAIN_TARGET, $sformatf(
        "back in ACTIVE %0d cycles after the retrain request, target %0d", cycles, RETRAIN_TARGET));
    env.check_no_trainerror();
    env.check_trained(CFG.MAX_RATE, half);
    exp_mask[lane] = 1'b1;
    if (exact) begin
      env.check_lane_fail(r, m, exp_mask);
    end else begin
      got_rx = env.csr[r].ltsm_lane_fail[m];
      got_tx = env.csr[1-r].ltsm_lane_fail[m];
      env.rpt.check((got_rx == '0 || got_rx == exp_mask) && (got_tx == '0 || got_tx == exp_mask),
                    $sformatf(
                    "to die %0d module %0d: lane fail %h / %h, expected 0 or %h",
                    r,
                    m,
                    got_rx,
                    got_tx,
                    exp_mask
                    ));
    end
    env.traffic(2000);
    env.check_trained(CFG.MAX_RATE, half);
  endtask
endclass
