// =============================================================================
// crn_tb_trk_lane_rules.sv : tracker lane-rule checks off for a spacing test
// =============================================================================

// The injected ACTs of dr10_spacing_error break the spacing rule and can meet
// a lane-1 ACT of the same rank, which the lane-rule assertions of the
// tracker and of the injected rank's table pipeline flag. Verilator applies
// $assertoff to every assertion of the model whatever its scope argument, so
// these checks are turned off through their own enables and every other
// assertion stays on. The file is in the tracker build's testbench list
// only, because the base build has no tracker.
module crn_tb_trk_lane_rules ();

  bit lane_rules;

  initial lane_rules = !$test$plusargs("crn_act_errors");

  always @(crn_tb.u_tests_trk.spacing_sva_off) begin
    crn_tb.u_dut.g_tracker.u_tracker.u_sva.lane_rules =
        lane_rules && !crn_tb.u_tests_trk.spacing_sva_off;
  end

  for (genvar r = 0; r < crn_pkg::NUM_RANKS; r++) begin : g_rank
    always @(crn_tb.u_tests_trk.spacing_sva_off) begin
      crn_tb.u_dut.g_tracker.u_tracker.g_rank[r].u_pipe.u_sva.lane_rules =
          lane_rules && !(crn_tb.u_tests_trk.spacing_sva_off && (crn_tb.u_tests_trk.sp_rank == r));
    end
  end

endmodule

bind crn_hot_row_tracker crn_tb_trk_lane_rules u_lane_rules ();
