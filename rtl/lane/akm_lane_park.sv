// Writes of one lane that wait for a page copy of their line.
// A parked write keeps its data in a small RAM until the migration engine
// wakes the lane, and then it is sent back through translation one at a time
// through a read register. A write returns only while its tenant can take a
// miss slot, so it never has to step aside. The lane reserves a place here
// for every write before it takes the write, so a park never fails.
module akm_lane_park
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   park_valid,
    input logic                   park_ready_now,
    input logic [LINE_ADDR_W-1:0] park_line,
    input logic [   TENANT_W-1:0] park_tenant,
    input logic [ LANE_TAG_W-1:0] park_tag,
    input logic [     DATA_W-1:0] park_data,

    input logic wake,
    input logic [NUM_TENANTS-1:0] holding,

    output logic          return_valid,
    input  logic          return_take,
    output akm_lane_req_t return_req,

    output logic [PARK_COUNT_W-1:0] count
);

  akm_park_state_e [LANE_PARK-1:0] slot_state;
  logic [LANE_PARK-1:0][LINE_ADDR_W-1:0] slot_line;
  logic [LANE_PARK-1:0][TENANT_W-1:0] slot_tenant;
  logic [LANE_PARK-1:0][LANE_TAG_W-1:0] slot_tag;

  logic free_found;
  logic [LANE_PARK_W-1:0] free_index;
  logic [LANE_PARK-1:0] slot_ready;
  logic ready_found;
  logic [LANE_PARK_W-1:0] ready_index;
  logic return_load;
  logic held_blocked;
  logic [PARK_COUNT_W-1:0] used_count;

  logic held_valid;
  logic [LANE_PARK_W-1:0] held_index;
  logic [LINE_ADDR_W-1:0] held_line;
  logic [TENANT_W-1:0] held_tenant;
  logic [LANE_TAG_W-1:0] held_tag;
  logic [DATA_W-1:0] held_data;

  // Slot choice
  // A ready write is offered only while its tenant is below its shares, by
  // the same rule as the share wait queue. The slot in the return register
  // stays ready until it is taken, so it is left out here.
  always_comb begin
    for (int index = 0; index < LANE_PARK; index++) begin
      slot_ready[index] = (slot_state[index] == PARK_READY) && !holding[slot_tenant[index]]
          && !(held_valid && (held_index == LANE_PARK_W'(index)));
    end
  end

  always_comb begin
    free_found  = 1'b0;
    free_index  = '0;
    ready_found = 1'b0;
    ready_index = '0;
    used_count  = '0;
    for (int index = LANE_PARK - 1; index >= 0; index--) begin
      if (slot_state[index] == PARK_FREE) begin
        free_found = 1'b1;
        free_index = LANE_PARK_W'(index);
      end
      if (slot_ready[index]) begin
        ready_found = 1'b1;
        ready_index = LANE_PARK_W'(index);
      end
    end
    for (int index = 0; index < LANE_PARK; index++) begin
      used_count = used_count + PARK_COUNT_W'(slot_state[index] != PARK_FREE);
    end
  end

  assign count = used_count;
  assign return_load = ready_found && (!held_valid || return_take);

  // Slot states
  // A write parked in a wake cycle may have been looked up before the event
  // that woke the lane, so it is ready at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < LANE_PARK; index++) begin
        slot_state[index] <= PARK_FREE;
      end
    end else begin
      for (int index = 0; index < LANE_PARK; index++) begin
        if (wake && (slot_state[index] == PARK_WAIT)) begin
          slot_state[index] <= PARK_READY;
        end
        if (return_take && (held_index == LANE_PARK_W'(index))) begin
          slot_state[index] <= PARK_FREE;
        end
        if (park_valid && free_found && (free_index == LANE_PARK_W'(index))) begin
          slot_state[index] <= (park_ready_now || wake) ? PARK_READY : PARK_WAIT;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LANE_PARK; index++) begin
      if (park_valid && (free_index == LANE_PARK_W'(index))) begin
        slot_line[index]   <= park_line;
        slot_tenant[index] <= park_tenant;
        slot_tag[index]    <= park_tag;
      end
    end
  end

  // Write data
  // A slot becomes ready at the earliest in the cycle after its write, so the
  // RAM never reads and writes one address together.
  akm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LANE_PARK)
  ) u_data_ram (
      .clk(clk),
      .we(park_valid),
      .waddr(free_index),
      .wdata(park_data),
      .re(return_load),
      .raddr(ready_index),
      .rdata(held_data)
  );

  // Return register
  // A held write whose tenant took its last slot since the load is dropped,
  // and its slot, still ready, is offered again later. Holding it instead
  // would keep every other parked write back.
  assign held_blocked = held_valid && holding[held_tenant];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (return_load) begin
      held_valid <= 1'b1;
    end else if (return_take || held_blocked) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (return_load) begin
      held_index  <= ready_index;
      held_line   <= slot_line[ready_index];
      held_tenant <= slot_tenant[ready_index];
      held_tag    <= slot_tag[ready_index];
    end
  end

  assign return_valid = held_valid && !held_blocked;
  assign return_req = '{
          write: 1'b1,
          bias_only: 1'b0,
          line: held_line,
          tenant: held_tenant,
          tag: held_tag,
          data: held_data
      };

endmodule
