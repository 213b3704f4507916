// Layout top of the hotness tracker with flat ports

module akm_hot_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  akm_cfg_t                                cfg,
    input  akm_hot_report_forward_t [NUM_BANKS-1:0] report_forward,
    output akm_candidate_forward_t                  cand_forward,
    input  akm_candidate_backward_t                 cand_backward,
    output akm_hot_stat_forward_t                   stat_forward
);

  akm_cfg_if cfg_if ();
  akm_hot_report_if report_if[NUM_BANKS] ();
  akm_candidate_if cand_if ();
  akm_tier_stat_if stat_if ();

  assign cfg_if.cfg = cfg;

  // Lanes
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign report_if[lane].valid  = report_forward[lane].valid;
    assign report_if[lane].page   = report_forward[lane].page;
    assign report_if[lane].tenant = report_forward[lane].tenant;
    assign report_if[lane].in_hbm = report_forward[lane].in_hbm;
  end

  // Migration engine
  assign cand_forward.head_valid = cand_if.head_valid;
  assign cand_forward.head_page = cand_if.head_page;
  assign cand_if.pop_valid = cand_backward.pop_valid;
  assign cand_if.pop_tenant = cand_backward.pop_tenant;
  assign cand_if.drop_valid = cand_backward.drop_valid;
  assign cand_if.drop_tenant = cand_backward.drop_tenant;
  assign cand_if.drop_page = cand_backward.drop_page;

  // Statistics
  assign stat_forward.untracked = stat_if.untracked;
  assign stat_forward.hot_dropped = stat_if.hot_dropped;
  assign stat_forward.hot_ready = stat_if.hot_ready;

  akm_hot u_hot (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg_if),
      .report(report_if),
      .cand  (cand_if),
      .stat  (stat_if)
  );

endmodule
