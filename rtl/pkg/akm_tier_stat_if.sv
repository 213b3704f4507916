// Tiering events and status for the control registers
interface akm_tier_stat_if;
  import akm_pkg::*;

  // Hotness tracker
  logic [2:0] untracked;
  logic [2:0] hot_dropped;
  logic hot_ready;

  // Migration engine
  logic promoted;
  logic [TENANT_W-1:0] promoted_tenant;
  logic demoted;
  logic [TENANT_W-1:0] demoted_tenant;
  logic mig_dropped;

  // Frame allocator
  logic [FRAME_COUNT_W-1:0] free_frames;
  logic rebuild_done;

  modport hot(output untracked, output hot_dropped, output hot_ready);
  modport mig(
      output promoted,
      output promoted_tenant,
      output demoted,
      output demoted_tenant,
      output mig_dropped
  );
  modport alloc(output free_frames, output rebuild_done);
  modport ctrl(
      input untracked,
      input hot_dropped,
      input hot_ready,
      input promoted,
      input promoted_tenant,
      input demoted,
      input demoted_tenant,
      input mig_dropped,
      input free_frames,
      input rebuild_done
  );
endinterface
