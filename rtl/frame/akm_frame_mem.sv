// Memory source of the frame allocator.
// Four clients take turns into a head register, and the head goes out once
// no access to its line is in flight. Every access holds one of MEM_SLOTS
// slots from issue to answer, and the slot number is the memory tag. Requests
// leave in the order they were accepted.
module akm_frame_mem
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic hold,
    output logic idle,

    input  logic           [CLIENTS-1:0] client_valid,
    output logic           [CLIENTS-1:0] client_ready,
    input  akm_frame_req_t [CLIENTS-1:0] client_req,

    output logic [   CLIENTS-1:0] answer_valid,
    output logic [     CTX_W-1:0] answer_ctx,
    output logic [HBM_LINE_W-1:0] answer_line,
    output logic                  answer_err,
    output logic [    DATA_W-1:0] answer_data,

    output logic         mem_req_valid,
    input  logic         mem_req_ready,
    output akm_mem_req_t mem_req,
    input  logic         mem_rsp_valid,
    // The answer's write flag is not needed, because the slot's context says
    // what the access was
    // verilator lint_off UNUSEDSIGNAL
    input  akm_mem_rsp_t mem_rsp
    // verilator lint_on UNUSEDSIGNAL
);

  logic [MEM_SLOTS-1:0] slot_busy;
  logic [MEM_SLOTS-1:0][HBM_LINE_W-1:0] slot_line;
  logic [MEM_SLOTS-1:0][CLIENT_W-1:0] slot_client;
  logic [MEM_SLOTS-1:0][CTX_W-1:0] slot_ctx;

  logic [CLIENTS-1:0] grant;
  logic [CLIENT_W-1:0] grant_idx;
  logic grant_valid;
  logic stage_open;
  logic accept;

  logic head_valid;
  logic [CLIENT_W-1:0] head_client;
  akm_frame_req_t head;
  logic [MEM_SLOTS-1:0] line_match;
  logic conflict;
  logic free_found;
  logic [MEM_SLOT_W-1:0] free_slot;
  logic out_open;
  logic load;

  logic rsp_valid;
  logic [MEM_SLOT_W-1:0] rsp_slot;
  logic [1:0] rsp_resp;
  logic [DATA_W-1:0] rsp_data;

  // Client pick into the head register
  akm_rr_arb #(
      .N(CLIENTS)
  ) u_client_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(hold ? '0 : client_valid),
      .advance(accept),
      .grant(grant),
      .grant_idx(grant_idx),
      .grant_valid(grant_valid)
  );

  assign stage_open = !head_valid || load;
  assign accept = grant_valid && stage_open && !hold;
  assign client_ready = accept ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (stage_open) begin
      head_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      head <= client_req[grant_idx];
      head_client <= grant_idx;
    end
  end

  // A head whose line is in flight waits for that access to answer
  always_comb begin
    for (int slot = 0; slot < MEM_SLOTS; slot++) begin
      line_match[slot] = slot_busy[slot] && (slot_line[slot] == head.line);
    end
  end

  assign conflict = (line_match != '0);

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int slot = MEM_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_busy[slot]) begin
        free_found = 1'b1;
        free_slot  = MEM_SLOT_W'(slot);
      end
    end
  end

  assign out_open = !mem_req_valid || mem_req_ready;
  assign idle = !head_valid && !mem_req_valid && (slot_busy == '0);
  assign load = head_valid && !conflict && free_found && out_open;

  // Request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_req_valid <= 1'b0;
    end else if (out_open) begin
      mem_req_valid <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mem_req.port  <= MEM_PORT_W'(hbm_port_of(head.line));
      mem_req.write <= head.write;
      mem_req.addr  <= MEM_ADDR_W'({head.line, LINE_OFFSET_W'(0)});
      mem_req.tag   <= MEM_TAG_W'(free_slot);
      mem_req.strb  <= head.strb;
      mem_req.data  <= head.data;
    end
  end

  // Answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= mem_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rsp_valid) begin
      rsp_slot <= mem_rsp.tag[MEM_SLOT_W-1:0];
      rsp_resp <= mem_rsp.resp;
      rsp_data <= mem_rsp.data;
    end
  end

  always_comb begin
    answer_valid = '0;
    answer_valid[slot_client[rsp_slot]] = rsp_valid;
  end

  assign answer_ctx  = slot_ctx[rsp_slot];
  assign answer_line = slot_line[rsp_slot];
  assign answer_err  = (rsp_resp != AXI_RESP_OKAY);
  assign answer_data = rsp_data;

  // Slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      for (int slot = 0; slot < MEM_SLOTS; slot++) begin
        if (load && (free_slot == MEM_SLOT_W'(slot))) begin
          slot_busy[slot] <= 1'b1;
        end else if (rsp_valid && (rsp_slot == MEM_SLOT_W'(slot))) begin
          slot_busy[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      slot_line[free_slot]   <= head.line;
      slot_client[free_slot] <= head_client;
      slot_ctx[free_slot]    <= head.ctx;
    end
  end

endmodule
