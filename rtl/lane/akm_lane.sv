// Lane between one bank and the memory ports.
// A request translates its page in the translation buffer; on a miss it waits
// in the miss unit while younger requests to translated pages go on. In the
// cycle a request moves to the route stage we ask the migration engine about
// its line, and the stage after that picks the tier, port and address. Memory
// answers go straight back to the bank, and failed requests answer in the
// free cycles between them.
module akm_lane
  import akm_pkg::*;
  import akm_lane_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_lane_if.lane bank,
    akm_remap_if.lane remap,
    akm_mig_lookup_if.lane mig,
    akm_hot_report_if.lane hot,
    akm_accessed_if.lane accessed,
    akm_mem_if.src mem,
    akm_fault_if.src fault
);

  localparam int unsigned OUT_COUNT_W = $clog2(LANE_OUT_DEPTH + 1);
  localparam logic [FAULT_SRC_W-1:0] FAULT_SOURCE = FSRC_LANE0 + FAULT_SRC_W'(BANK_ID);

  logic running;

  logic translate_valid;
  akm_lane_req_t translate_req;
  logic translate_leave;
  logic tlb_hit;
  akm_remap_entry_t tlb_entry;

  logic alloc_valid;
  logic alloc_ready;
  logic replay_valid;
  logic replay_take;
  akm_lane_req_t replay_req;
  logic replay_err;
  akm_remap_entry_t replay_entry;
  logic install_valid;
  logic [PAGE_W-1:0] install_page;
  akm_remap_entry_t install_entry;

  logic route_room;
  logic route_load;
  logic translate_take;
  akm_lane_req_t route_next_req;

  logic route_valid;
  akm_lane_req_t route_req;
  logic route_walk_err;
  logic route_bias_dev;
  logic route_home_in_hbm;
  logic [FRAME_W-1:0] route_home_frame;
  logic route_in_hbm;
  logic [FRAME_W-1:0] route_frame;
  logic route_to_dest;
  logic [FRAME_W-1:0] frame_first;
  logic [FRAME_W:0] frame_end;
  logic frame_bad;
  logic route_fail;
  logic [LINE_IN_PAGE_W-1:0] route_line_in_page;
  logic [FRAME_W+LINE_IN_PAGE_W-1:0] route_hbm_line;
  akm_mem_req_t route_mem;
  akm_lane_err_t route_answer;

  logic out_push;
  logic out_push_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  logic err_push;
  logic err_push_ready;
  logic [OUT_COUNT_W-1:0] err_count;
  logic err_valid;
  logic err_pop;
  akm_lane_err_t err_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Translate stage
  assign bank.req_ready = running && (!translate_valid || translate_leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      translate_valid <= 1'b0;
    end else if (bank.req_ready) begin
      translate_valid <= bank.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bank.req_valid && bank.req_ready) begin
      translate_req <= bank.req;
    end
  end

  akm_lane_tlb u_tlb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_page(page_of(translate_req.line)),
      .lookup_hit(tlb_hit),
      .lookup_entry(tlb_entry),
      .install_valid(install_valid),
      .install_page(install_page),
      .install_entry(install_entry),
      .shoot_valid(remap.shoot_valid),
      .shoot_page(remap.shoot_page)
  );

  assign alloc_valid = translate_valid && !tlb_hit;

  akm_lane_miss u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_req(translate_req),
      .replay_valid(replay_valid),
      .replay_take(replay_take),
      .replay_req(replay_req),
      .replay_err(replay_err),
      .replay_entry(replay_entry),
      .install_valid(install_valid),
      .install_page(install_page),
      .install_entry(install_entry),
      .remap(remap)
  );

  // Entry to the route stage
  // Both output queues keep room for whatever is in the route stage now, so
  // the route stage never stalls and the migration answer is used in the
  // cycle it arrives. Replays go first.
  assign route_room = (out_count + OUT_COUNT_W'(route_valid) < OUT_COUNT_W'(LANE_OUT_DEPTH))
      && (err_count + OUT_COUNT_W'(route_valid) < OUT_COUNT_W'(LANE_OUT_DEPTH));
  assign replay_take = replay_valid && route_room;
  assign translate_take = translate_valid && tlb_hit && route_room && !replay_valid;
  assign route_load = replay_take || translate_take;
  assign translate_leave = translate_take || (alloc_valid && alloc_ready);
  assign route_next_req = replay_take ? replay_req : translate_req;

  assign mig.valid = route_load;
  assign mig.page = page_of(route_next_req.line);
  assign mig.line_in_page = route_next_req.line[LINE_IN_PAGE_W-1:0];
  assign mig.write = route_next_req.write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_valid <= 1'b0;
    end else begin
      route_valid <= route_load;
    end
  end

  always_ff @(posedge clk) begin
    if (route_load) begin
      route_req <= route_next_req;
      route_walk_err <= replay_take && replay_err;
      route_bias_dev <= replay_take ? replay_entry.bias_dev : tlb_entry.bias_dev;
      route_home_in_hbm <= replay_take ? replay_entry.in_hbm : tlb_entry.in_hbm;
      route_home_frame <= replay_take ? replay_entry.frame : tlb_entry.frame;
    end
  end

  // Route stage
  // A read of a line already copied by a page operation goes to its
  // destination. Writes always go to the translated home here.
  assign route_to_dest = mig.hit && mig.read_dest && !route_req.write;
  assign route_in_hbm  = route_to_dest ? mig.dest.in_hbm : route_home_in_hbm;
  assign route_frame   = route_to_dest ? mig.dest.frame : route_home_frame;

  always_ff @(posedge clk) begin
    frame_first <= cfg.cfg.frame_first;
    frame_end   <= {1'b0, cfg.cfg.frame_first} + cfg.cfg.frame_count;
  end

  assign frame_bad = route_in_hbm
      && ((route_frame < frame_first) || ({1'b0, route_frame} >= frame_end));
  assign route_fail = route_walk_err || frame_bad;

  assign route_line_in_page = route_req.line[LINE_IN_PAGE_W-1:0];
  assign route_hbm_line = {route_frame, route_line_in_page};

  always_comb begin
    route_mem.write = route_req.write;
    route_mem.tag   = {route_bias_dev, route_req.tag};
    route_mem.strb  = '1;
    route_mem.data  = route_req.data;
    if (route_in_hbm) begin
      route_mem.port = MEM_PORT_W'(hbm_port_of(route_hbm_line));
      route_mem.addr = MEM_ADDR_W'({route_hbm_line, LINE_OFFSET_W'(0)});
    end else begin
      route_mem.port = MEM_PORT_W'(NUM_HBM_PORTS) + MEM_PORT_W'(ddr_port_of(route_req.line));
      route_mem.addr = MEM_ADDR_W'({route_req.line, LINE_OFFSET_W'(0)});
    end
  end

  assign route_answer = '{
          write: route_req.write,
          tag: route_req.tag,
          bias_dev: !route_walk_err && route_bias_dev
      };

  assign out_push = route_valid && !route_fail;
  assign err_push = route_valid && route_fail;

  akm_fifo #(
      .WIDTH($bits(akm_mem_req_t)),
      .DEPTH(LANE_OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data(route_mem),
      .pop_valid(mem.req_valid),
      .pop_ready(mem.req_ready),
      .pop_data(mem.req),
      .count(out_count)
  );

  akm_fifo #(
      .WIDTH($bits(akm_lane_err_t)),
      .DEPTH(LANE_OUT_DEPTH)
  ) u_err_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(err_push),
      .push_ready(err_push_ready),
      .push_data(route_answer),
      .pop_valid(err_valid),
      .pop_ready(err_pop),
      .pop_data(err_head),
      .count(err_count)
  );

  // Reports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot.valid <= 1'b0;
      accessed.valid <= 1'b0;
      fault.valid <= 1'b0;
    end else begin
      hot.valid <= out_push;
      accessed.valid <= out_push && route_in_hbm;
      fault.valid <= route_valid && frame_bad && !route_walk_err;
    end
  end

  always_ff @(posedge clk) begin
    if (route_valid) begin
      hot.page <= page_of(route_req.line);
      hot.tenant <= route_req.tenant;
      accessed.frame <= route_frame;
      fault.fault.kind <= FLT_BAD_FRAME;
      fault.fault.source <= FAULT_SOURCE;
      fault.fault.tenant <= route_req.tenant;
      fault.fault.line <= route_req.line;
    end
  end

  // Answers to the bank
  // Memory answers cannot wait, so failed requests use the cycles without one.
  assign err_pop = err_valid && !mem.rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank.rsp_valid <= 1'b0;
    end else begin
      bank.rsp_valid <= mem.rsp_valid || err_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem.rsp_valid) begin
      bank.rsp.write <= mem.rsp.write;
      bank.rsp.tag <= mem.rsp.tag[LANE_TAG_W-1:0];
      bank.rsp.err <= (mem.rsp.resp != AXI_RESP_OKAY);
      bank.rsp.bias_dev <= mem.rsp.tag[LANE_TAG_W];
      bank.rsp.data <= mem.rsp.data;
    end else if (err_valid) begin
      bank.rsp.write <= err_head.write;
      bank.rsp.tag <= err_head.tag;
      bank.rsp.err <= 1'b1;
      bank.rsp.bias_dev <= err_head.bias_dev;
      bank.rsp.data <= '0;
    end
  end

endmodule
