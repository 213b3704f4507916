// S1 to S3 of the bank pipeline up to the decision: the tag and filter read,
// the S2 compares and the registers between the stages. S3 gets the compares
// corrected for the decision one cycle earlier, the set as last written, and
// the payload and fill data of its op.
module akm_bank_stages
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_TENANTS-1:0][BANK_WAYS-1:0] way_mask,
    input logic [LINE_ADDR_W-1:0] flush_lo,
    input logic [LINE_ADDR_W-1:0] flush_hi,
    input logic fence_valid,
    input logic [PAGE_W-1:0] fence_page,

    output logic init_done,
    input akm_pipe_op_t s0,
    input akm_payload_t s0_payload,
    output akm_pipe_op_t s1,
    output akm_pipe_op_t s2,
    output akm_pipe_op_t s3,

    output akm_lookup_t s3_lookup,
    output akm_tag_set_t s3_tag_base,
    output akm_sf_set_t s3_sf_base,
    output logic s3_after_same_set,
    output logic s3_fenced_q,
    output akm_payload_t s3_payload,
    output logic [DATA_W-1:0] s3_fill_data,
    output logic s3_fill_arrived_q,
    output logic s3_wbb_ready_q,

    input akm_tag_set_t tag_new,
    input akm_sf_set_t sf_new,
    input logic trk_alloc_valid,
    input logic [TRACKER_W-1:0] trk_alloc_idx,
    input logic [LINE_ADDR_W-1:0] trk_alloc_line,
    input logic trk_free_valid,
    input logic [TRACKER_W-1:0] trk_free_idx,
    input logic rq_insert_valid,
    input logic [REPLAY_W-1:0] rq_free_idx,
    input logic claim_alloc_valid,
    input logic [WBB_W-1:0] claim_idx,
    input logic [LINE_ADDR_W-1:0] claim_line,

    input logic [TRACKERS-1:0] trk_lookup_match,
    input akm_trk_entry_t trk_entry[TRACKERS],
    input akm_payload_t fill_payload,
    input logic [DATA_W-1:0] fill_buffer_data,
    output logic trk_hit,
    output logic [TRACKER_W-1:0] trk_idx,

    input logic [REPLAY_ENTRIES-1:0] rq_lookup_match,
    input logic [REPLAY_ENTRIES-1:0] rq_valid,
    input logic [REPLAY_ENTRIES-1:0] rq_has_next,
    input akm_payload_t rq_payload,
    input akm_payload_t park_payload,
    output logic tail_valid,
    output logic [REPLAY_W-1:0] tail_idx,

    output logic [LINE_ADDR_W-1:0] wbb_lookup_line[3],
    input logic wbb_lookup_hit[3],
    input logic [WBB_W-1:0] wbb_lookup_idx[3],
    input logic [WBB_ENTRIES-1:0] wbb_valid,
    input logic [WBB_ENTRIES-1:0] wbb_writable,
    input logic [WBB_ENTRIES-1:0] wbb_has_data,
    input logic [WBB_ENTRIES-1:0] wbb_hold,
    input logic wbb_free_any,
    input logic [DATA_W-1:0] wbb_read_data,
    output logic s2_wbb_read,
    output logic [WBB_W-1:0] s2_wbb_idx,
    output logic wbb_hit[3],
    output logic [WBB_W-1:0] wbb_idx[3],
    output logic wbb_ok[3]
);

  akm_payload_t s1_payload;
  akm_payload_t s2_payload;
  akm_payload_t s3_payload_q;
  akm_lookup_t lookup;
  akm_tag_set_t tag_cur;
  akm_sf_set_t sf_cur;
  akm_tag_set_t last_tag;
  akm_sf_set_t last_sf;
  akm_tag_set_t s3_tag_set;
  akm_sf_set_t s3_sf_set;
  logic s3_fill_from_wbb_q;
  logic s3_fill_from_payload_q;

  //--------------------------------------------------------------------------
  // S1: tag and filter read (in akm_bank_tags)
  //--------------------------------------------------------------------------

  akm_bank_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .read_valid(s1.valid),
      .read_set(s1.set),
      .lookup_set(s2.set),
      .tag_set(tag_cur),
      .sf_set(sf_cur),
      .write_valid(s3.valid),
      .write_set(s3.set),
      .tag_wdata(tag_new),
      .sf_wdata(sf_new),
      .last_tag(last_tag),
      .last_sf(last_sf)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1 <= '0;
      s2 <= '0;
    end else begin
      s1 <= s0;
      s2 <= s1;
    end
  end

  always_ff @(posedge clk) begin
    s1_payload <= s0_payload;
    s2_payload <= s1_payload;
  end

  //--------------------------------------------------------------------------
  // S2: compares
  //--------------------------------------------------------------------------

  akm_bank_lookup #(
      .BANK_ID(BANK_ID)
  ) u_lookup (
      .op(s2.ctl.op),
      .line(s2.ctl.line),
      .set(s2.set),
      .way_mask(way_mask[s2.ctl.tenant]),
      .flush_lo(flush_lo),
      .flush_hi(flush_hi),
      .tag_set(tag_cur),
      .sf_set(sf_cur),
      .result(lookup)
  );

  assign wbb_lookup_line[0] = s2.ctl.line;
  assign wbb_lookup_line[1] = is_way_probe_op(s2.ctl.op) ? lookup.probe_line : lookup.victim_line;
  assign wbb_lookup_line[2] = lookup.sf_victim_line;

  // A fill from the write-back buffer reads it in S2. Its tracker is looked up
  // in S1, which is safe because a fill's tracker keeps its buffer entry until
  // the fill decides.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_wbb_read <= 1'b0;
    end else begin
      s2_wbb_read <= s1.valid && s1.fill && trk_entry[s1.trk].from_wbb;
    end
  end

  always_ff @(posedge clk) begin
    s2_wbb_idx <= trk_entry[s1.trk].wbb_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3 <= '0;
      s3_fill_arrived_q <= 1'b0;
      s3_wbb_ready_q <= 1'b0;
      s3_fill_from_wbb_q <= 1'b0;
      s3_fill_from_payload_q <= 1'b0;
      s3_after_same_set <= 1'b0;
      s3_fenced_q <= 1'b0;
    end else begin
      s3_fenced_q <= fence_valid && page_of(s2.ctl.line) == fence_page;
      s3 <= s2;
      s3_after_same_set <= s2.valid && s3.valid && s2.set == s3.set;
      s3_fill_arrived_q <= trk_entry[s2.trk].data_arrived;
      s3_wbb_ready_q <= s2_wbb_read && wbb_has_data[s2_wbb_idx] && !wbb_hold[s2_wbb_idx];
      s3_fill_from_wbb_q <= s2_wbb_read;
      s3_fill_from_payload_q <= trk_entry[s2.trk].from_payload;
    end
  end

  always_ff @(posedge clk) begin
    s3_payload_q <= s2_payload;
    s3_lookup <= lookup;
    s3_tag_set <= tag_cur;
    s3_sf_set <= sf_cur;
  end

  //--------------------------------------------------------------------------
  // S3: inputs of the decision
  //--------------------------------------------------------------------------

  always_comb begin
    if (s3.fill) begin
      s3_payload = fill_payload;
    end else if (s3.park) begin
      s3_payload = park_payload;
    end else if (s3.replay) begin
      s3_payload = rq_payload;
    end else begin
      s3_payload = s3_payload_q;
    end
  end

  assign s3_tag_base = s3_after_same_set ? last_tag : s3_tag_set;
  assign s3_sf_base  = s3_after_same_set ? last_sf : s3_sf_set;
  always_comb begin
    if (s3_fill_from_wbb_q) begin
      s3_fill_data = wbb_read_data;
    end else if (s3_fill_from_payload_q) begin
      s3_fill_data = fill_payload.data;
    end else begin
      s3_fill_data = fill_buffer_data;
    end
  end

  akm_bank_fwd u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .s2_trk_match(trk_lookup_match),
      .s2_rq_match(rq_lookup_match),
      .s2_wbb_hit(wbb_lookup_hit),
      .s2_wbb_idx(wbb_lookup_idx),
      .s2_line(s2.ctl.line),
      .line(s3.ctl.line),
      .victim_line(is_way_probe_op(s3.ctl.op) ? s3_lookup.probe_line : s3_lookup.victim_line),
      .sf_victim_line(s3_lookup.sf_victim_line),
      .trk_alloc_valid(trk_alloc_valid),
      .trk_alloc_idx(trk_alloc_idx),
      .trk_alloc_line(trk_alloc_line),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .rq_insert_valid(rq_insert_valid && !is_probe_op(s3.ctl.op)),
      .rq_insert_idx(rq_free_idx),
      .claim_alloc_valid(claim_alloc_valid),
      .claim_idx(claim_idx),
      .claim_line(claim_line),
      .trk_hit(trk_hit),
      .trk_idx(trk_idx),
      .rq_valid(rq_valid),
      .rq_has_next(rq_has_next),
      .tail_valid(tail_valid),
      .tail_idx(tail_idx),
      .wbb_valid(wbb_valid),
      .wbb_writable(wbb_writable),
      .wbb_free_any(wbb_free_any),
      .wbb_hit(wbb_hit),
      .wbb_idx(wbb_idx),
      .wbb_ok(wbb_ok)
  );

endmodule
