// One AXI4 master toward an HBM or DDR5 controller.
// A write is accepted one per cycle, round-robin over the sources, and takes
// its write ID at once: its data goes into the write data RAM under that ID and
// only its address waits in the source's queue. Reads wait whole in their own
// queues. Two round-robin arbiters issue at most one AR and one AW per cycle,
// and W beats are read from the RAM in AW order. Read data lands in the data
// RAM slot of its ID, answered IDs wait in per-source ready lists, and each
// cycle the port offers one read and one write answer to akm_mem_ports.
module akm_mem_port
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Source requests for this port
    input  logic         [NUM_MEM_SOURCES-1:0] read_valid,
    output logic         [NUM_MEM_SOURCES-1:0] read_ready,
    input  logic         [NUM_MEM_SOURCES-1:0] write_valid,
    output logic         [NUM_MEM_SOURCES-1:0] write_ready,
    input  akm_mem_req_t                       source_req [NUM_MEM_SOURCES],

    // Answers toward the sources, one read and one write per cycle
    output logic                         read_offer_valid,
    output logic         [MEM_SRC_W-1:0] read_offer_source,
    input  logic                         read_offer_accept,
    output logic                         read_answer_valid,
    output logic         [MEM_SRC_W-1:0] read_answer_source,
    output akm_mem_rsp_t                 read_answer,
    output logic                         write_offer_valid,
    output logic         [MEM_SRC_W-1:0] write_offer_source,
    input  logic                         write_offer_accept,
    output logic                         write_answer_valid,
    output logic         [MEM_SRC_W-1:0] write_answer_source,
    output akm_mem_rsp_t                 write_answer,

    // AXI4 master
    output logic [MEM_ID_W-1:0] axi_awid,
    output logic [MEM_ADDR_W-1:0] axi_awaddr,
    output logic [AXI_LEN_W-1:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [DATA_W-1:0] axi_wdata,
    output logic [STRB_W-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [MEM_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [MEM_ID_W-1:0] axi_arid,
    output logic [MEM_ADDR_W-1:0] axi_araddr,
    output logic [AXI_LEN_W-1:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [MEM_ID_W-1:0] axi_rid,
    input logic [DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready
);

  // Read IDs have the top bit clear and write IDs have it set, so the two
  // pools together keep every ID unique among the port's accesses
  localparam int unsigned POOL_ENTRIES = 2 ** (MEM_ID_W - 1);
  localparam int unsigned POOL_ID_W = MEM_ID_W - 1;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [MEM_TAG_W-1:0]  tag;
  } read_entry_t;

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] addr;
    logic [POOL_ID_W-1:0]  id;
  } write_entry_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
  } address_beat_t;

  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } write_beat_t;

  typedef struct packed {
    logic [1:0]        resp;
    logic [DATA_W-1:0] data;
  } read_slot_t;

  // Write acceptance, round-robin from a priority pointer. Each source's
  // ready is worked out on its own from the requests that outrank it, and
  // the one-hot grant that selects the write data is that ready ANDed with the
  // request. This keeps the grant's buffer tree off the path to req_ready.
  logic write_id_available;
  logic [POOL_ID_W-1:0] write_id;
  logic [NUM_MEM_SOURCES-1:0] write_room;
  logic [NUM_MEM_SOURCES-1:0] write_contender;
  logic [NUM_MEM_SOURCES-1:0] write_accept;
  logic [MEM_SRC_W-1:0] write_accept_source;
  logic [MEM_SRC_W-1:0] write_pointer_q;
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_SOURCES-1:0] write_outranked_by;
  logic write_take;
  write_beat_t accept_beat;
  logic [MEM_TAG_W-1:0] accept_tag;

  assign write_contender = write_valid & write_room;

  // Source t outranks source s when t comes first counting up from the pointer
  always_comb begin
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      for (int unsigned t = 0; t < NUM_MEM_SOURCES; t++) begin
        if (t < s) begin
          write_outranked_by[s][t] = (MEM_SRC_W'(t) >= write_pointer_q)
              || (MEM_SRC_W'(s) < write_pointer_q);
        end else if (t > s) begin
          write_outranked_by[s][t] = (MEM_SRC_W'(t) >= write_pointer_q)
              && (MEM_SRC_W'(s) < write_pointer_q);
        end else begin
          write_outranked_by[s][t] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      write_ready[s] = write_room[s] && write_id_available
          && ((write_contender & write_outranked_by[s]) == '0);
    end
  end

  assign write_accept = write_valid & write_ready;
  assign write_take = |write_accept;

  always_comb begin
    write_accept_source = '0;
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      if (write_accept[s]) begin
        write_accept_source = MEM_SRC_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (write_take) begin
      write_pointer_q <= (write_accept_source == MEM_SRC_W'(NUM_MEM_SOURCES - 1)) ? '0
          : write_accept_source + 1'b1;
    end
  end

  // Accepted write, selected by the one-hot grant
  always_comb begin
    accept_beat = '0;
    accept_tag  = '0;
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      accept_beat.strb = accept_beat.strb | ({STRB_W{write_accept[s]}} & source_req[s].strb);
      accept_beat.data = accept_beat.data | ({DATA_W{write_accept[s]}} & source_req[s].data);
      accept_tag = accept_tag | ({MEM_TAG_W{write_accept[s]}} & source_req[s].tag);
    end
  end

  // Source queues
  logic [NUM_MEM_SOURCES-1:0] read_pending;
  logic [NUM_MEM_SOURCES-1:0] write_pending;
  logic [NUM_MEM_SOURCES-1:0] read_grant;
  logic [NUM_MEM_SOURCES-1:0] write_grant;
  read_entry_t read_head[NUM_MEM_SOURCES];
  write_entry_t write_head[NUM_MEM_SOURCES];
  logic [NUM_MEM_SOURCES-1:0][1:0][1:0] unused_queue_count;
  logic [1:0][1:0] unused_out_count;
  logic [2:0] unused_w_order_count;

  for (genvar s = 0; s < NUM_MEM_SOURCES; s++) begin : g_queue
    read_entry_t  read_entry;
    write_entry_t write_entry;

    assign read_entry.addr  = source_req[s].addr;
    assign read_entry.tag   = source_req[s].tag;
    assign write_entry.addr = source_req[s].addr;
    assign write_entry.id   = write_id;

    akm_fifo #(
        .WIDTH($bits(read_entry_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_read_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(read_valid[s]),
        .push_ready(read_ready[s]),
        .push_data(read_entry),
        .pop_valid(read_pending[s]),
        .pop_ready(read_grant[s]),
        .pop_data(read_head[s]),
        .count(unused_queue_count[s][0])
    );

    akm_fifo #(
        .WIDTH($bits(write_entry_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_write_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(write_accept[s]),
        .push_ready(write_room[s]),
        .push_data(write_entry),
        .pop_valid(write_pending[s]),
        .pop_ready(write_grant[s]),
        .pop_data(write_head[s]),
        .count(unused_queue_count[s][1])
    );
  end

  // Read issue
  logic read_id_available;
  logic [POOL_ID_W-1:0] read_id;
  logic ar_push_ready;
  logic read_can_issue;
  logic read_issue;
  logic [MEM_SRC_W-1:0] read_issue_source;
  address_beat_t ar_push_beat;
  address_beat_t ar_beat;
  logic ar_valid;
  logic read_release;
  logic [POOL_ID_W-1:0] read_release_id;
  logic read_free_valid;
  logic [POOL_ID_W-1:0] read_free_id;

  assign read_can_issue = read_id_available && ar_push_ready;

  akm_rr_arb #(
      .N(NUM_MEM_SOURCES)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(read_pending & {NUM_MEM_SOURCES{read_can_issue}}),
      .advance(1'b1),
      .grant(read_grant),
      .grant_idx(read_issue_source),
      .grant_valid(read_issue)
  );

  akm_mem_id_pool #(
      .ENTRIES(POOL_ENTRIES)
  ) u_read_ids (
      .clk(clk),
      .rst_n(rst_n),
      .available(read_id_available),
      .take(read_issue),
      .id(read_id),
      .release_valid(read_free_valid),
      .release_id(read_free_id)
  );

  assign ar_push_beat.id   = {1'b0, read_id};
  assign ar_push_beat.addr = read_head[read_issue_source].addr;

  akm_fifo #(
      .WIDTH($bits(address_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_ar_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_issue),
      .push_ready(ar_push_ready),
      .push_data(ar_push_beat),
      .pop_valid(ar_valid),
      .pop_ready(axi_arready),
      .pop_data(ar_beat),
      .count(unused_out_count[0])
  );

  // Write issue. The AW carries the ID taken at acceptance, and the same ID
  // joins the W order so that W beats follow AW order.
  logic aw_push_ready;
  logic w_order_push_ready;
  logic write_can_issue;
  logic write_issue;
  logic [MEM_SRC_W-1:0] write_issue_source;
  write_entry_t write_issue_entry;
  address_beat_t aw_push_beat;
  address_beat_t aw_beat;
  logic aw_valid;
  logic write_release;
  logic [POOL_ID_W-1:0] write_release_id;
  logic write_free_valid;
  logic [POOL_ID_W-1:0] write_free_id;

  assign write_can_issue = aw_push_ready && w_order_push_ready;

  akm_rr_arb #(
      .N(NUM_MEM_SOURCES)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(write_pending & {NUM_MEM_SOURCES{write_can_issue}}),
      .advance(1'b1),
      .grant(write_grant),
      .grant_idx(write_issue_source),
      .grant_valid(write_issue)
  );

  akm_mem_id_pool #(
      .ENTRIES(POOL_ENTRIES)
  ) u_write_ids (
      .clk(clk),
      .rst_n(rst_n),
      .available(write_id_available),
      .take(write_take),
      .id(write_id),
      .release_valid(write_free_valid),
      .release_id(write_free_id)
  );

  assign write_issue_entry = write_head[write_issue_source];
  assign aw_push_beat.id   = {1'b1, write_issue_entry.id};
  assign aw_push_beat.addr = write_issue_entry.addr;

  akm_fifo #(
      .WIDTH($bits(address_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_aw_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(write_issue),
      .push_ready(aw_push_ready),
      .push_data(aw_push_beat),
      .pop_valid(aw_valid),
      .pop_ready(axi_awready),
      .pop_data(aw_beat),
      .count(unused_out_count[1])
  );

  // W beats
  logic w_order_valid;
  logic [POOL_ID_W-1:0] w_order_id;
  logic w_step;
  logic w_load;
  logic w_loaded_q;
  write_beat_t w_beat;

  akm_fifo #(
      .WIDTH(POOL_ID_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(write_issue),
      .push_ready(w_order_push_ready),
      .push_data(write_issue_entry.id),
      .pop_valid(w_order_valid),
      .pop_ready(w_step),
      .pop_data(w_order_id),
      .count(unused_w_order_count)
  );

  // The beat on W is the RAM output itself, which holds while no read is
  // made, so the next beat is read only as the current one leaves
  assign w_step = !w_loaded_q || axi_wready;
  assign w_load = w_order_valid && w_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_loaded_q <= 1'b0;
    end else if (w_step) begin
      w_loaded_q <= w_order_valid;
    end
  end

  akm_ram_1r1w #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(POOL_ENTRIES)
  ) u_write_data (
      .clk(clk),
      .we(write_take),
      .waddr(write_id),
      .wdata(accept_beat),
      .re(w_load),
      .raddr(w_order_id),
      .rdata(w_beat)
  );

  // AXI request channels, dropped at once when reset is asserted so that no
  // handshake can complete on a reset edge
  assign axi_arvalid = ar_valid && rst_n;
  assign axi_arid = ar_beat.id;
  assign axi_araddr = ar_beat.addr;
  assign axi_arlen = '0;
  assign axi_arsize = AXI_SIZE_LINE;
  assign axi_arburst = AXI_BURST_INCR;

  assign axi_awvalid = aw_valid && rst_n;
  assign axi_awid = aw_beat.id;
  assign axi_awaddr = aw_beat.addr;
  assign axi_awlen = '0;
  assign axi_awsize = AXI_SIZE_LINE;
  assign axi_awburst = AXI_BURST_INCR;

  assign axi_wvalid = w_loaded_q && rst_n;
  assign axi_wdata = w_beat.data;
  assign axi_wstrb = w_beat.strb;
  assign axi_wlast = 1'b1;

  assign axi_rready = rst_n;
  assign axi_bready = rst_n;

  // Answer arrival. Read data goes straight into the slot of its ID, and the
  // owner of the ID is read in the same cycle.
  logic r_fire;
  logic b_fire;
  logic r_valid_q;
  logic [POOL_ID_W-1:0] r_id_q;
  logic b_valid_q;
  logic [POOL_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic [MEM_SRC_W-1:0] read_owner;
  logic [MEM_SRC_W-1:0] write_owner;
  read_slot_t arrival_slot;
  logic unused_id_msb;
  logic unused_rlast;

  assign r_fire = axi_rvalid && axi_rready;
  assign b_fire = axi_bvalid && axi_bready;
  assign arrival_slot.resp = axi_rresp;
  assign arrival_slot.data = axi_rdata;
  assign unused_id_msb = ^{axi_rid[MEM_ID_W-1], axi_bid[MEM_ID_W-1]};
  assign unused_rlast = axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_fire;
      b_valid_q <= b_fire;
    end
  end

  always_ff @(posedge clk) begin
    r_id_q   <= axi_rid[POOL_ID_W-1:0];
    b_id_q   <= axi_bid[POOL_ID_W-1:0];
    b_resp_q <= axi_bresp;
  end

  akm_ram_1r1w #(
      .WIDTH(MEM_SRC_W),
      .DEPTH(POOL_ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_read_owners (
      .clk(clk),
      .we(read_issue),
      .waddr(read_id),
      .wdata(read_issue_source),
      .re(r_fire),
      .raddr(axi_rid[POOL_ID_W-1:0]),
      .rdata(read_owner)
  );

  akm_ram_1r1w #(
      .WIDTH(MEM_SRC_W),
      .DEPTH(POOL_ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_write_owners (
      .clk(clk),
      .we(write_take),
      .waddr(write_id),
      .wdata(write_accept_source),
      .re(b_fire),
      .raddr(axi_bid[POOL_ID_W-1:0]),
      .rdata(write_owner)
  );

  // Ready lists
  logic [NUM_MEM_SOURCES-1:0] read_answered;
  logic [NUM_MEM_SOURCES-1:0] write_answered;
  logic [POOL_ID_W-1:0] read_pop_id;
  logic [POOL_ID_W-1:0] write_pop_id;

  assign read_release = read_offer_accept;
  assign write_release = write_offer_accept;
  assign read_release_id = read_pop_id;
  assign write_release_id = write_pop_id;

  // Released IDs reach their pools one cycle later. The popped ID comes from
  // the offer arbiter and the list heads late in the cycle, and the pool's
  // bitmap decode and refill would not fit behind it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_free_valid  <= 1'b0;
      write_free_valid <= 1'b0;
    end else begin
      read_free_valid  <= read_release;
      write_free_valid <= write_release;
    end
  end

  always_ff @(posedge clk) begin
    read_free_id  <= read_release_id;
    write_free_id <= write_release_id;
  end

  akm_mem_ready_lists #(
      .LISTS  (NUM_MEM_SOURCES),
      .ENTRIES(POOL_ENTRIES)
  ) u_read_lists (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(r_valid_q),
      .push_list(read_owner),
      .push_id(r_id_q),
      .pop_valid(read_release),
      .pop_list(read_offer_source),
      .pop_id(read_pop_id),
      .nonempty(read_answered)
  );

  akm_mem_ready_lists #(
      .LISTS  (NUM_MEM_SOURCES),
      .ENTRIES(POOL_ENTRIES)
  ) u_write_lists (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(b_valid_q),
      .push_list(write_owner),
      .push_id(b_id_q),
      .pop_valid(write_release),
      .pop_list(write_offer_source),
      .pop_id(write_pop_id),
      .nonempty(write_answered)
  );

  // Offers, one source per channel
  logic [NUM_MEM_SOURCES-1:0] unused_read_offer_grant;
  logic [NUM_MEM_SOURCES-1:0] unused_write_offer_grant;

  akm_rr_arb #(
      .N(NUM_MEM_SOURCES)
  ) u_read_offer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(read_answered),
      .advance(read_offer_accept),
      .grant(unused_read_offer_grant),
      .grant_idx(read_offer_source),
      .grant_valid(read_offer_valid)
  );

  akm_rr_arb #(
      .N(NUM_MEM_SOURCES)
  ) u_write_offer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(write_answered),
      .advance(write_offer_accept),
      .grant(unused_write_offer_grant),
      .grant_idx(write_offer_source),
      .grant_valid(write_offer_valid)
  );

  // Data, tags and write responses, read in the cycle of the accept
  read_slot_t read_slot;
  logic [MEM_TAG_W-1:0] read_tag;
  logic [MEM_TAG_W-1:0] write_tag;
  logic [1:0] write_status;

  akm_ram_1r1w #(
      .WIDTH($bits(read_slot_t)),
      .DEPTH(POOL_ENTRIES)
  ) u_read_data (
      .clk(clk),
      .we(r_fire),
      .waddr(axi_rid[POOL_ID_W-1:0]),
      .wdata(arrival_slot),
      .re(read_release),
      .raddr(read_pop_id),
      .rdata(read_slot)
  );

  akm_ram_1r1w #(
      .WIDTH(MEM_TAG_W),
      .DEPTH(POOL_ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_read_tags (
      .clk(clk),
      .we(read_issue),
      .waddr(read_id),
      .wdata(read_head[read_issue_source].tag),
      .re(read_release),
      .raddr(read_pop_id),
      .rdata(read_tag)
  );

  akm_ram_1r1w #(
      .WIDTH(MEM_TAG_W),
      .DEPTH(POOL_ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_write_tags (
      .clk(clk),
      .we(write_take),
      .waddr(write_id),
      .wdata(accept_tag),
      .re(write_release),
      .raddr(write_pop_id),
      .rdata(write_tag)
  );

  akm_ram_1r1w #(
      .WIDTH(2),
      .DEPTH(POOL_ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_write_status (
      .clk(clk),
      .we(b_valid_q),
      .waddr(b_id_q),
      .wdata(b_resp_q),
      .re(write_release),
      .raddr(write_pop_id),
      .rdata(write_status)
  );

  // Answers, one cycle after the accept
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_answer_valid  <= 1'b0;
      write_answer_valid <= 1'b0;
    end else begin
      read_answer_valid  <= read_offer_accept;
      write_answer_valid <= write_offer_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (read_offer_accept) begin
      read_answer_source <= read_offer_source;
    end
    if (write_offer_accept) begin
      write_answer_source <= write_offer_source;
    end
  end

  assign read_answer.write = 1'b0;
  assign read_answer.tag = read_tag;
  assign read_answer.resp = read_slot.resp;
  assign read_answer.data = read_slot.data;

  assign write_answer.write = 1'b1;
  assign write_answer.tag = write_tag;
  assign write_answer.resp = write_status;
  assign write_answer.data = '0;

endmodule
