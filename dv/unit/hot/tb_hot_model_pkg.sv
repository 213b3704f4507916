// Reference model of the hotness table, quotas and candidate queue
package tb_hot_model_pkg;
  import akm_pkg::*;

  localparam int unsigned SUBS = HOT_SUBTABLES;
  localparam int unsigned SETS = HOT_SETS_PER_SUB;
  localparam int unsigned WAYS = HOT_WAYS;
  localparam int unsigned SHARE = CANDIDATES_PER_TENANT;

  typedef struct {
    bit valid;
    bit [3:0] tenant;
    int unsigned count;
    bit [25:0] page;
  } way_t;

  class hot_model;
    way_t table_ways[SUBS][SETS][WAYS];
    int unsigned entries[NUM_TENANTS];
    int unsigned quota[NUM_TENANTS];
    int unsigned threshold[NUM_TENANTS];
    bit [25:0] queue[NUM_TENANTS][$];

    // Events the design reports to control
    longint untracked_quota;
    longint dropped;
    longint candidates;
    longint updates;

    // Closest a tenant came to its quota when a new entry was wanted
    int min_headroom;

    function new();
      reset();
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        quota[tenant] = 1024;
        threshold[tenant] = 64;
      end
    endfunction

    function void reset();
      foreach (table_ways[sub, set, way]) begin
        table_ways[sub][set][way].valid  = 1'b0;
        table_ways[sub][set][way].tenant = '0;
        table_ways[sub][set][way].count  = 0;
        table_ways[sub][set][way].page   = '0;
      end
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        entries[tenant] = 0;
        queue[tenant].delete();
      end
      untracked_quota = 0;
      dropped = 0;
      candidates = 0;
      updates = 0;
      min_headroom = 1 << 20;
    endfunction

    function int find(input int sub, input int set, input bit [25:0] page);
      for (int way = 0; way < WAYS; way++) begin
        if (table_ways[sub][set][way].valid && (table_ways[sub][set][way].page == page)) begin
          return way;
        end
      end
      return -1;
    endfunction

    // Lowest counter among the ways that pass the filter, lowest way on a tie
    // (filter 0: any valid way, 1: ways of tenant, 2: ways of other tenants
    // that are over their quota)
    function int lowest(input int sub, input int set, input int filter, input bit [3:0] tenant);
      int best;
      best = -1;
      for (int way = 0; way < WAYS; way++) begin
        way_t entry;
        bit   pass;
        entry = table_ways[sub][set][way];
        case (filter)
          0: pass = entry.valid;
          1: pass = entry.valid && (entry.tenant == tenant);
          default:
          pass = entry.valid && (entry.tenant != tenant)
              && (entries[entry.tenant] > quota[entry.tenant]);
        endcase
        if (pass && ((best < 0) || (entry.count < table_ways[sub][set][best].count))) begin
          best = way;
        end
      end
      return best;
    endfunction

    function int first_free(input int sub, input int set);
      for (int way = 0; way < WAYS; way++) begin
        if (!table_ways[sub][set][way].valid) begin
          return way;
        end
      end
      return -1;
    endfunction

    // One update of a page by count accesses
    function void update(input bit [25:0] page, input bit [3:0] tenant, input bit in_hbm,
                         input int unsigned count);
      int sub;
      int set;
      int way;
      int victim;
      int unsigned old_count;
      int unsigned new_count;
      bit [3:0] owner;

      updates++;
      sub = int'(hot_sub_of(page));
      set = int'(hot_set_of(page));
      way = find(sub, set, page);
      if (way >= 0) begin
        owner = table_ways[sub][set][way].tenant;
        old_count = table_ways[sub][set][way].count;
      end else begin
        victim = first_free(sub, set);
        if (victim < 0) begin
          victim = lowest(sub, set, 2, tenant);
        end
        if (victim < 0) begin
          victim = lowest(sub, set, 0, tenant);
        end
        if (table_ways[sub][set][victim].valid
            && (table_ways[sub][set][victim].tenant == tenant)) begin
          way = victim;
        end else begin
          if (int'(quota[tenant]) - int'(entries[tenant]) < min_headroom) begin
            min_headroom = int'(quota[tenant]) - int'(entries[tenant]);
          end
          if (entries[tenant] < quota[tenant]) begin
            way = victim;
            entries[tenant]++;
            if (table_ways[sub][set][victim].valid) begin
              entries[table_ways[sub][set][victim].tenant]--;
            end
          end else begin
            way = lowest(sub, set, 1, tenant);
          end
        end
        if (way < 0) begin
          untracked_quota++;
          return;
        end
        owner = tenant;
        old_count = 0;
        table_ways[sub][set][way].valid = 1'b1;
        table_ways[sub][set][way].tenant = tenant;
        table_ways[sub][set][way].page = page;
      end

      new_count = old_count + count;
      if (new_count > 255) begin
        new_count = 255;
      end
      if (!in_hbm && (threshold[owner] != 0) && (old_count < threshold[owner])
          && (new_count >= threshold[owner])) begin
        if (queue[owner].size() < SHARE) begin
          queue[owner].push_back(page);
          candidates++;
        end else begin
          dropped++;
          new_count = threshold[owner] / 2;
        end
      end
      table_ways[sub][set][way].count = new_count;
    endfunction

    // A candidate given up by the migration engine
    function void drop(input bit [25:0] page, input bit [3:0] tenant);
      int sub;
      int set;
      int way;
      sub = int'(hot_sub_of(page));
      set = int'(hot_set_of(page));
      way = find(sub, set, page);
      if (way >= 0) begin
        table_ways[sub][set][way].count = threshold[tenant] / 2;
      end
    endfunction

    function void sweep_set(input int sub, input int set);
      for (int way = 0; way < WAYS; way++) begin
        if (table_ways[sub][set][way].valid) begin
          table_ways[sub][set][way].count = table_ways[sub][set][way].count / 2;
          if (table_ways[sub][set][way].count == 0) begin
            table_ways[sub][set][way].valid = 1'b0;
            entries[table_ways[sub][set][way].tenant]--;
          end
        end
      end
    endfunction

    function void sweep_all();
      for (int sub = 0; sub < SUBS; sub++) begin
        for (int set = 0; set < SETS; set++) begin
          sweep_set(sub, set);
        end
      end
    endfunction

    // Counter of a page, or -1 when it is not tracked
    function int count_of(input bit [25:0] page);
      int way;
      way = find(int'(hot_sub_of(page)), int'(hot_set_of(page)), page);
      return (way < 0) ? -1 : int'(table_ways[hot_sub_of(page)][hot_set_of(page)][way].count);
    endfunction

    function int depth_total();
      int total;
      total = 0;
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        total += queue[tenant].size();
      end
      return total;
    endfunction
  endclass

endpackage
