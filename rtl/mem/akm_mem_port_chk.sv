// Checker bound to every akm_mem_port: AXI rules, ID use, RAM use and answer timing.
module akm_mem_port_chk
  import akm_pkg::*;
#(
    localparam int unsigned POOL_ENTRIES = 2 ** (MEM_ID_W - 1),
    localparam int unsigned POOL_ID_W = MEM_ID_W - 1
) (
    input logic clk,
    input logic rst_n,

    input logic [MEM_ID_W-1:0] axi_awid,
    input logic [MEM_ADDR_W-1:0] axi_awaddr,
    input logic [AXI_LEN_W-1:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic [DATA_W-1:0] axi_wdata,
    input logic [STRB_W-1:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic [MEM_ID_W-1:0] axi_bid,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [MEM_ID_W-1:0] axi_arid,
    input logic [MEM_ADDR_W-1:0] axi_araddr,
    input logic [AXI_LEN_W-1:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic [MEM_ID_W-1:0] axi_rid,
    input logic axi_rlast,
    input logic axi_rvalid,
    input logic axi_rready,

    input logic read_issue,
    input logic [POOL_ID_W-1:0] read_id,
    input logic [MEM_ADDR_W-1:0] read_addr,
    input logic [NUM_MEM_SOURCES-1:0] write_valid,
    input logic [NUM_MEM_SOURCES-1:0] write_room,
    input logic [NUM_MEM_SOURCES-1:0] write_accept,
    input logic write_id_available,
    input logic write_take,
    input logic [POOL_ID_W-1:0] write_id,
    input logic [STRB_W-1:0] write_strb,
    input logic [DATA_W-1:0] write_data,
    input logic write_issue,
    input logic [POOL_ID_W-1:0] write_issue_id,
    input logic [MEM_ADDR_W-1:0] write_addr,
    input logic w_load,
    input logic [POOL_ID_W-1:0] w_load_id,
    input logic w_loaded_q,
    input logic b_valid_q,
    input logic [POOL_ID_W-1:0] b_id_q,
    input logic read_release,
    input logic [POOL_ID_W-1:0] read_release_id,
    input logic write_release,
    input logic [POOL_ID_W-1:0] write_release_id,
    input logic read_offer_valid,
    input logic read_offer_accept,
    input logic read_answer_valid,
    input logic write_offer_valid,
    input logic write_offer_accept,
    input logic write_answer_valid
);

  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [MEM_ADDR_W-1:0] addr;
  } address_beat_t;

  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } write_beat_t;

  // IDs in use (issue to release), at memory (handshake to answer) and
  // answered (answer to release)
  logic [POOL_ENTRIES-1:0] read_in_use;
  logic [POOL_ENTRIES-1:0] read_at_memory;
  logic [POOL_ENTRIES-1:0] read_answered;
  logic [POOL_ENTRIES-1:0] write_in_use;
  logic [POOL_ENTRIES-1:0] write_at_memory;
  logic [POOL_ENTRIES-1:0] write_answered;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  logic [POOL_ID_W-1:0] ar_index;
  logic [POOL_ID_W-1:0] aw_index;
  logic [POOL_ID_W-1:0] r_index;
  logic [POOL_ID_W-1:0] b_index;

  assign ar_fire  = axi_arvalid && axi_arready;
  assign aw_fire  = axi_awvalid && axi_awready;
  assign w_fire   = axi_wvalid && axi_wready;
  assign r_fire   = axi_rvalid && axi_rready;
  assign b_fire   = axi_bvalid && axi_bready;
  assign ar_index = axi_arid[POOL_ID_W-1:0];
  assign aw_index = axi_awid[POOL_ID_W-1:0];
  assign r_index  = axi_rid[POOL_ID_W-1:0];
  assign b_index  = axi_bid[POOL_ID_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_in_use <= '0;
      read_at_memory <= '0;
      read_answered <= '0;
      write_in_use <= '0;
      write_at_memory <= '0;
      write_answered <= '0;
    end else begin
      if (read_release) begin
        read_in_use[read_release_id]   <= 1'b0;
        read_answered[read_release_id] <= 1'b0;
      end
      if (read_issue) begin
        read_in_use[read_id] <= 1'b1;
      end
      if (ar_fire) begin
        read_at_memory[ar_index] <= 1'b1;
      end
      if (r_fire) begin
        read_at_memory[r_index] <= 1'b0;
        read_answered[r_index]  <= 1'b1;
      end
      if (write_release) begin
        write_in_use[write_release_id]   <= 1'b0;
        write_answered[write_release_id] <= 1'b0;
      end
      if (write_take) begin
        write_in_use[write_id] <= 1'b1;
      end
      if (aw_fire) begin
        write_at_memory[aw_index] <= 1'b1;
      end
      if (b_fire) begin
        write_at_memory[b_index] <= 1'b0;
        write_answered[b_index]  <= 1'b1;
      end
    end
  end

  // Write data as accepted, by ID
  write_beat_t accepted_beat[POOL_ENTRIES];

  always_ff @(posedge clk) begin
    if (write_take) begin
      accepted_beat[write_id] <= {write_strb, write_data};
    end
  end

  // Issue order of AR, AW and W
  address_beat_t ar_order[$];
  address_beat_t aw_order[$];
  write_beat_t w_order[$];
  address_beat_t ar_expected;
  address_beat_t aw_expected;
  write_beat_t w_expected;
  logic ar_known;
  logic aw_known;
  logic w_known;

  always_comb begin
    ar_known = (ar_order.size() != 0);
    aw_known = (aw_order.size() != 0);
    w_known = (w_order.size() != 0);
    ar_expected = ar_known ? ar_order[0] : '0;
    aw_expected = aw_known ? aw_order[0] : '0;
    w_expected = w_known ? w_order[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_order.delete();
      aw_order.delete();
      w_order.delete();
    end else begin
      if (ar_fire && ar_known) begin
        void'(ar_order.pop_front());
      end
      if (aw_fire && aw_known) begin
        void'(aw_order.pop_front());
      end
      if (w_fire && w_known) begin
        void'(w_order.pop_front());
      end
      if (read_issue) begin
        ar_order.push_back({1'b0, read_id, read_addr});
      end
      if (write_issue) begin
        aw_order.push_back({1'b1, write_issue_id, write_addr});
        w_order.push_back(accepted_beat[write_issue_id]);
      end
    end
  end

  // Accepts of the previous cycle
  logic out_of_reset_q;
  logic read_accept_q;
  logic write_accept_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
    read_accept_q  <= read_offer_accept;
    write_accept_q <= write_offer_accept;
  end

  // No request while in reset, answers always taken out of it
  quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready)
  else $error("%m: AXI valid or ready high in reset");

  answers_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rready && axi_bready)
  else $error("%m: RREADY or BREADY low out of reset");

  // Single-beat line accesses
  ar_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arlen == '0 && axi_arsize == 3'd6 && axi_arburst == AXI_BURST_INCR)
  else $error("%m: AR is not a single 64-byte beat");

  aw_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> axi_awlen == '0 && axi_awsize == 3'd6 && axi_awburst == AXI_BURST_INCR)
  else $error("%m: AW is not a single 64-byte beat");

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> axi_wlast)
  else $error("%m: W beat without WLAST");

  // ID use
  read_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> !read_in_use[read_id])
  else $error("%m: read ID %0d issued while in use", read_id);

  write_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) write_take |-> !write_in_use[write_id])
  else $error("%m: write ID %0d taken while in use", write_id);

  write_issue_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_issue |-> write_in_use[write_issue_id] && !write_at_memory[write_issue_id])
  else $error("%m: write ID %0d issued without an accepted write", write_issue_id);

  // Write acceptance: one source per cycle, only a requester with queue room
  // and a free ID
  accept_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_accept))
  else $error("%m: more than one write accepted");

  accept_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_accept & ~(write_valid & write_room)) == '0)
  else $error("%m: write accepted from a source without a request or room");

  accept_with_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_take |-> write_id_available && write_accept != '0)
  else $error("%m: write ID taken without an accepted write");

  accept_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_id_available && (write_valid & write_room) != '0 |-> write_take)
  else $error("%m: a write could be accepted but was not");

  // W beats come from the RAM slot of an ID that is in use and not yet sent
  w_load_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) w_load |-> write_in_use[w_load_id])
  else $error("%m: W beat read for free ID %0d", w_load_id);

  w_valid_is_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid == w_loaded_q)
  else $error("%m: WVALID disagrees with the loaded beat");

  // No RAM is read and written at one address in one cycle, where the macro
  // would give undefined data
  write_data_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_take && w_load |-> write_id != w_load_id)
  else $error("%m: write data RAM read and written at ID %0d", write_id);

  read_data_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && read_release |-> r_index != read_release_id)
  else $error("%m: read data RAM read and written at ID %0d", r_index);

  read_tag_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && read_release |-> read_id != read_release_id)
  else $error("%m: read tag RAM read and written at ID %0d", read_id);

  write_tag_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_take && write_release |-> write_id != write_release_id)
  else $error("%m: write tag RAM read and written at ID %0d", write_id);

  write_status_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && write_release |-> b_id_q != write_release_id)
  else $error("%m: write status RAM read and written at ID %0d", b_id_q);

  read_owner_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && r_fire |-> read_id != r_index)
  else $error("%m: read owner RAM read and written at ID %0d", read_id);

  write_owner_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_take && b_fire |-> write_id != b_index)
  else $error("%m: write owner RAM read and written at ID %0d", write_id);

  ar_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> ar_known && {axi_arid, axi_araddr} == ar_expected)
  else $error("%m: AR %h is not the next issued read", axi_arid);

  aw_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> aw_known && {axi_awid, axi_awaddr} == aw_expected)
  else $error("%m: AW %h is not the next issued write", axi_awid);

  w_in_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> w_known && {axi_wstrb, axi_wdata} == w_expected)
  else $error("%m: W beat is not the data of the next issued write");

  ar_id_not_at_memory :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_at_memory[ar_index])
  else $error("%m: AR ID %h already outstanding", axi_arid);

  aw_id_not_at_memory :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !write_at_memory[aw_index])
  else $error("%m: AW ID %h already outstanding", axi_awid);

  // Every answer matches an outstanding access, and its slot is free
  r_matches_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid |-> !axi_rid[MEM_ID_W-1] && read_at_memory[r_index] && !read_answered[r_index]
      && axi_rlast)
  else $error("%m: R with ID %h matches no outstanding read", axi_rid);

  b_matches_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid |-> axi_bid[MEM_ID_W-1] && write_at_memory[b_index] && !write_answered[b_index])
  else $error("%m: B with ID %h matches no outstanding write", axi_bid);

  // Answers handed on only after they arrived
  read_release_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_release |-> read_in_use[read_release_id] && read_answered[read_release_id])
  else $error("%m: read ID %0d released before its data", read_release_id);

  write_release_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_release |-> write_in_use[write_release_id] && write_answered[write_release_id])
  else $error("%m: write ID %0d released before its B", write_release_id);

  read_accept_only_offer :
  assert property (@(posedge clk) disable iff (!rst_n) read_offer_accept |-> read_offer_valid)
  else $error("%m: read accept without an offer");

  write_accept_only_offer :
  assert property (@(posedge clk) disable iff (!rst_n) write_offer_accept |-> write_offer_valid)
  else $error("%m: write accept without an offer");

  read_answer_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> read_answer_valid == read_accept_q)
  else $error("%m: read answer not one cycle after its accept");

  write_answer_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> write_answer_valid == write_accept_q)
  else $error("%m: write answer not one cycle after its accept");

  // Stable request channels
  akm_handshake_chk #(
      .WIDTH(MEM_ID_W + MEM_ADDR_W + AXI_LEN_W + 5)
  ) u_ar_handshake_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(axi_arvalid),
      .ready(axi_arready),
      .payload({axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst})
  );

  akm_handshake_chk #(
      .WIDTH(MEM_ID_W + MEM_ADDR_W + AXI_LEN_W + 5)
  ) u_aw_handshake_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(axi_awvalid),
      .ready(axi_awready),
      .payload({axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst})
  );

  akm_handshake_chk #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_w_handshake_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(axi_wvalid),
      .ready(axi_wready),
      .payload({axi_wdata, axi_wstrb, axi_wlast})
  );

endmodule

bind akm_mem_port akm_mem_port_chk u_akm_mem_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .axi_awid(axi_awid),
    .axi_awaddr(axi_awaddr),
    .axi_awlen(axi_awlen),
    .axi_awsize(axi_awsize),
    .axi_awburst(axi_awburst),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_wdata(axi_wdata),
    .axi_wstrb(axi_wstrb),
    .axi_wlast(axi_wlast),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_bid(axi_bid),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .axi_arid(axi_arid),
    .axi_araddr(axi_araddr),
    .axi_arlen(axi_arlen),
    .axi_arsize(axi_arsize),
    .axi_arburst(axi_arburst),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_rid(axi_rid),
    .axi_rlast(axi_rlast),
    .axi_rvalid(axi_rvalid),
    .axi_rready(axi_rready),
    .read_issue(read_issue),
    .read_id(read_id),
    .read_addr(ar_push_beat.addr),
    .write_valid(write_valid),
    .write_room(write_room),
    .write_accept(write_accept),
    .write_id_available(write_id_available),
    .write_take(write_take),
    .write_id(write_id),
    .write_strb(accept_beat.strb),
    .write_data(accept_beat.data),
    .write_issue(write_issue),
    .write_issue_id(write_issue_entry.id),
    .write_addr(aw_push_beat.addr),
    .w_load(w_load),
    .w_load_id(w_order_id),
    .w_loaded_q(w_loaded_q),
    .b_valid_q(b_valid_q),
    .b_id_q(b_id_q),
    .read_release(read_release),
    .read_release_id(read_release_id),
    .write_release(write_release),
    .write_release_id(write_release_id),
    .read_offer_valid(read_offer_valid),
    .read_offer_accept(read_offer_accept),
    .read_answer_valid(read_answer_valid),
    .write_offer_valid(write_offer_valid),
    .write_offer_accept(write_offer_accept),
    .write_answer_valid(write_answer_valid)
);
