// Layout top of the migration engine with flat ports

module akm_mig_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  akm_cfg_t                                               cfg,
    input  akm_mig_lookup_forward_t  [NUM_BANKS-1:0]               lookup_forward,
    output akm_mig_lookup_backward_t [NUM_BANKS-1:0]               lookup_backward,
    output akm_shootdown_forward_t                                 shootdown_forward,
    input  akm_shootdown_backward_t                                shootdown_backward,
    output akm_wbb_query_forward_t   [NUM_BANKS-1:0]               wbb_forward,
    input  logic                     [NUM_BANKS-1:0]               wbb_busy,
    input  akm_candidate_forward_t                                 cand_forward,
    output akm_candidate_backward_t                                cand_backward,
    output akm_frame_forward_t                                     frame_forward,
    input  akm_frame_backward_t                                    frame_backward,
    output akm_mem_forward_t                                       mem_forward,
    input  akm_mem_backward_t                                      mem_backward,
    output akm_mig_stat_forward_t                                  stat_forward,
    output akm_fault_forward_t                                     fault_forward,
    output logic                                                   fence_valid,
    output logic                     [   PAGE_W-1:0]               fence_page,
    output logic                                                   flip_wake,
    output logic                                                   flip_wake_failed,
    output logic                                                   flip_wake_to_device,
    output logic                     [NUM_BANKS-1:0]               flip_req_refused,
    input  logic                     [NUM_BANKS-1:0]               flip_req_valid,
    output logic                     [NUM_BANKS-1:0]               flip_req_ready,
    input  logic                     [NUM_BANKS-1:0][  PAGE_W-1:0] flip_req_page,
    input  logic                     [NUM_BANKS-1:0][TENANT_W-1:0] flip_req_tenant,
    input  logic                                                   flip_cmd_valid,
    output logic                                                   flip_cmd_ready,
    input  logic                     [   PAGE_W-1:0]               flip_cmd_page,
    input  logic                                                   flip_cmd_to_device,
    input  logic                     [ TENANT_W-1:0]               flip_cmd_tenant,
    output logic                                                   flip_cmd_done,
    output logic                                                   flip_cmd_err,
    output logic                                                   drain_valid,
    input  logic                                                   drain_ready,
    output logic                     [   PAGE_W-1:0]               drain_page,
    output logic                                                   drain_to_device,
    input  logic                                                   drain_done
);

  akm_flip_if flip_if[NUM_BANKS] ();
  akm_flip_ctrl_if flip_ctrl_if ();

  akm_cfg_if cfg_if ();
  akm_mig_lookup_if lookup_if[NUM_BANKS] ();
  akm_shootdown_if shootdown_if ();
  akm_wbb_query_if wbb_if[NUM_BANKS] ();
  akm_candidate_if cand_if ();
  akm_frame_if frame_if ();
  akm_mem_if mem_if ();
  akm_tier_stat_if stat_if ();
  akm_fault_if fault_if ();

  assign cfg_if.cfg = cfg;

  // Lanes and banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign lookup_if[bank].valid = lookup_forward[bank].valid;
    assign lookup_if[bank].page = lookup_forward[bank].page;
    assign lookup_if[bank].line_in_page = lookup_forward[bank].line_in_page;
    assign lookup_if[bank].write = lookup_forward[bank].write;
    assign lookup_if[bank].wdone_valid = lookup_forward[bank].wdone_valid;
    assign lookup_if[bank].wdone_slot = lookup_forward[bank].wdone_slot;
    assign lookup_if[bank].wdone_line_in_page = lookup_forward[bank].wdone_line_in_page;
    assign lookup_if[bank].epoch_busy = lookup_forward[bank].epoch_busy;
    assign lookup_backward[bank].hit = lookup_if[bank].hit;
    assign lookup_backward[bank].slot = lookup_if[bank].slot;
    assign lookup_backward[bank].read_dest = lookup_if[bank].read_dest;
    assign lookup_backward[bank].write_both = lookup_if[bank].write_both;
    assign lookup_backward[bank].write_wait = lookup_if[bank].write_wait;
    assign lookup_backward[bank].dest = lookup_if[bank].dest;
    assign lookup_backward[bank].wake = lookup_if[bank].wake;
    assign lookup_backward[bank].epoch = lookup_if[bank].epoch;

    assign wbb_forward[bank].valid = wbb_if[bank].valid;
    assign wbb_forward[bank].line = wbb_if[bank].line;
    assign wbb_if[bank].busy = wbb_busy[bank];
  end

  // Remap unit
  assign shootdown_forward.write_valid = shootdown_if.write_valid;
  assign shootdown_forward.write_page = shootdown_if.write_page;
  assign shootdown_forward.write_entry = shootdown_if.write_entry;
  assign shootdown_forward.shoot_valid = shootdown_if.shoot_valid;
  assign shootdown_forward.shoot_page = shootdown_if.shoot_page;
  assign shootdown_if.write_ready = shootdown_backward.write_ready;
  assign shootdown_if.write_done = shootdown_backward.write_done;
  assign shootdown_if.write_err = shootdown_backward.write_err;
  assign shootdown_if.shoot_ready = shootdown_backward.shoot_ready;

  // Hotness tracker
  assign cand_if.head_valid = cand_forward.head_valid;
  assign cand_if.head_page = cand_forward.head_page;
  assign cand_backward.pop_valid = cand_if.pop_valid;
  assign cand_backward.pop_tenant = cand_if.pop_tenant;
  assign cand_backward.drop_valid = cand_if.drop_valid;
  assign cand_backward.drop_tenant = cand_if.drop_tenant;
  assign cand_backward.drop_page = cand_if.drop_page;

  // Frame allocator
  assign frame_forward.take_valid = frame_if.take_valid;
  assign frame_forward.take_tenant = frame_if.take_tenant;
  assign frame_forward.take_page = frame_if.take_page;
  assign frame_forward.free_valid = frame_if.free_valid;
  assign frame_forward.free_frame = frame_if.free_frame;
  assign frame_forward.free_tenant = frame_if.free_tenant;
  assign frame_forward.demote_ready = frame_if.demote_ready;
  assign frame_forward.quota_wait = frame_if.quota_wait;
  assign frame_forward.tokens_ok = frame_if.tokens_ok;
  assign frame_if.avail = frame_backward.avail;
  assign frame_if.take_done = frame_backward.take_done;
  assign frame_if.take_err = frame_backward.take_err;
  assign frame_if.take_frame = frame_backward.take_frame;
  assign frame_if.free_ready = frame_backward.free_ready;
  assign frame_if.demote_valid = frame_backward.demote_valid;
  assign frame_if.demote_frame = frame_backward.demote_frame;
  assign frame_if.demote_page = frame_backward.demote_page;
  assign frame_if.demote_tenant = frame_backward.demote_tenant;
  assign frame_if.quota_drop = frame_backward.quota_drop;

  // Memory, statistics and faults
  assign mem_forward.req_valid = mem_if.req_valid;
  assign mem_forward.req = mem_if.req;
  assign mem_if.req_ready = mem_backward.req_ready;
  assign mem_if.rsp_valid = mem_backward.rsp_valid;
  assign mem_if.rsp = mem_backward.rsp;
  assign stat_forward.promoted = stat_if.promoted;
  assign stat_forward.promoted_tenant = stat_if.promoted_tenant;
  assign stat_forward.demoted = stat_if.demoted;
  assign stat_forward.demoted_tenant = stat_if.demoted_tenant;
  assign stat_forward.mig_dropped = stat_if.mig_dropped;
  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;

  // Banks and control for bias flips; the fence is the same in every bank
  assign fence_valid = flip_if[0].fence_valid;
  assign fence_page = flip_if[0].fence_page;
  assign flip_wake = flip_if[0].wake;
  assign flip_wake_failed = flip_if[0].wake_failed;
  assign flip_wake_to_device = flip_if[0].wake_to_device;
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_flip
    assign flip_if[bank].req_valid = flip_req_valid[bank];
    assign flip_if[bank].req_page = flip_req_page[bank];
    assign flip_if[bank].req_tenant = flip_req_tenant[bank];
    assign flip_req_ready[bank] = flip_if[bank].req_ready;
    assign flip_req_refused[bank] = flip_if[bank].req_refused;
  end
  assign flip_ctrl_if.cmd_valid = flip_cmd_valid;
  assign flip_ctrl_if.cmd_page = flip_cmd_page;
  assign flip_ctrl_if.cmd_to_device = flip_cmd_to_device;
  assign flip_ctrl_if.cmd_tenant = flip_cmd_tenant;
  assign flip_cmd_ready = flip_ctrl_if.cmd_ready;
  assign flip_cmd_done = flip_ctrl_if.cmd_done;
  assign flip_cmd_err = flip_ctrl_if.cmd_err;
  assign drain_valid = flip_ctrl_if.drain_valid;
  assign drain_page = flip_ctrl_if.drain_page;
  assign drain_to_device = flip_ctrl_if.drain_to_device;
  assign flip_ctrl_if.drain_ready = drain_ready;
  assign flip_ctrl_if.drain_done = drain_done;

  akm_mig u_mig (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_if),
      .lookup   (lookup_if),
      .shootdown(shootdown_if),
      .wbb      (wbb_if),
      .cand     (cand_if),
      .frame    (frame_if),
      .mem      (mem_if),
      .flip     (flip_if),
      .flip_ctrl(flip_ctrl_if),
      .stat     (stat_if),
      .fault    (fault_if)
  );

endmodule
