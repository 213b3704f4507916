// Victim choice for one 16-way set: the lowest allowed free way, else the
// pseudo-LRU walk restricted to the allowed ways.
module akm_plru
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input  logic [    PLRU_W-1:0] bits,
    input  logic [ BANK_WAYS-1:0] allowed,
    input  logic [ BANK_WAYS-1:0] free,
    output logic [BANK_WAY_W-1:0] victim_way
);

  logic [BANK_WAYS-1:0] allowed_free;
  logic [BANK_WAY_W-1:0] free_way;
  logic [BANK_WAY_W-1:0] walk_way;
  logic [1:0] level1_any;
  logic [3:0] level2_any;
  logic [7:0] level3_any;

  assign allowed_free = allowed & free;

  // Lowest free way
  always_comb begin
    free_way = '0;
    for (int i = BANK_WAYS - 1; i >= 0; i--) begin
      if (allowed_free[i]) begin
        free_way = BANK_WAY_W'(i);
      end
    end
  end

  // Subtree occupancy
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      level3_any[i] = |allowed[2*i+:2];
    end
    for (int i = 0; i < 4; i++) begin
      level2_any[i] = |allowed[4*i+:4];
    end
    for (int i = 0; i < 2; i++) begin
      level1_any[i] = |allowed[8*i+:8];
    end
  end

  // Masked tree walk
  always_comb begin
    logic b3;
    logic b2;
    logic b1;
    logic b0;
    b3 = bits[0];
    if (!level1_any[b3]) begin
      b3 = !b3;
    end
    b2 = bits[1+b3];
    if (!level2_any[{b3, b2}]) begin
      b2 = !b2;
    end
    b1 = bits[3+{b3, b2}];
    if (!level3_any[{b3, b2, b1}]) begin
      b1 = !b1;
    end
    b0 = bits[7+{b3, b2, b1}];
    if (!allowed[{b3, b2, b1, b0}]) begin
      b0 = !b0;
    end
    walk_way = {b3, b2, b1, b0};
  end

  assign victim_way = (|allowed_free) ? free_way : walk_way;

endmodule
