// =============================================================================
// hw_l2_ref_lru.sv : full-cache LRU stacks of the monitor groups
// =============================================================================

package hw_l2_ref_lru_pkg;

  localparam int LRU_GROUPS = 4;
  localparam int LRU_MAX_WAYS = 16;

  class hw_l2_ref_lru;

    // -------------------------------------------------------------------------
    // Build and binding
    // -------------------------------------------------------------------------
    int unsigned            num_banks;
    int unsigned            sets_per_bank;
    int unsigned            num_ways;
    int unsigned            sampled_sets;
    int unsigned            addr_width;
    int unsigned            bank_bits;
    int unsigned            set_bits;
    int unsigned            ratio;

    bit                     enabled         [LRU_GROUPS];
    int unsigned            bound           [LRU_GROUPS];

    // -------------------------------------------------------------------------
    // Stacks and counts
    // -------------------------------------------------------------------------
    // One stack per group and global set, most recent tag first
    logic            [63:0] stack           [LRU_GROUPS][int]               [$];

    // Every set of the cache
    longint unsigned        accesses        [LRU_GROUPS];
    longint unsigned        hits            [LRU_GROUPS]     [LRU_MAX_WAYS];

    // Sampled sets only, the counts a monitor keeps exactly
    longint unsigned        sampled_accesses[LRU_GROUPS];
    longint unsigned        sampled_hits    [LRU_GROUPS]     [LRU_MAX_WAYS];

    bit                     counting;

    function new(input int unsigned banks, input int unsigned sets, input int unsigned ways,
                 input int unsigned sampled, input int unsigned address_width = 40);
      num_banks     = banks;
      sets_per_bank = sets;
      num_ways      = ways;
      sampled_sets  = sampled;
      addr_width    = address_width;
      bank_bits     = $clog2(banks);
      set_bits      = $clog2(sets);
      ratio         = (banks * sets) / sampled;
      if (ratio < 1) ratio = 1;
      counting = 1;
      for (int g = 0; g < LRU_GROUPS; g++) begin
        enabled[g] = 0;
        bound[g]   = 0;
      end
      clear_all();
    endfunction

    // -------------------------------------------------------------------------
    // Address map
    // -------------------------------------------------------------------------
    function automatic int unsigned bank_of(input logic [63:0] addr);
      int unsigned bank;
      bank = 0;
      for (int j = 0; j < int'(bank_bits); j++) begin
        bit value;
        value = 0;
        for (int i = 0; 6 + j + int'(bank_bits) * i <= 5 + int'(bank_bits + set_bits); i++)
        value ^= addr[6+j+int'(bank_bits)*i];
        bank |= int'(value) << j;
      end
      return bank;
    endfunction

    function automatic int unsigned set_of(input logic [63:0] addr);
      return int'((addr >> (6 + bank_bits)) & ((64'd1 << set_bits) - 1));
    endfunction

    function automatic logic [63:0] tag_of(input logic [63:0] addr);
      return (addr & ((64'd1 << addr_width) - 1)) >> (6 + bank_bits + set_bits);
    endfunction

    function automatic int unsigned global_set(input logic [63:0] addr);
      return set_of(addr) * num_banks + bank_of(addr);
    endfunction

    function automatic bit sampled(input int unsigned global_index);
      int unsigned block;
      block = global_index / ratio;
      return (global_index % ratio) == ((block * 29) % ratio);
    endfunction

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------
    // A new binding or enable clears the counts and keeps the stacks
    function automatic void bind_group(input int unsigned group, input bit enable,
                                       input int unsigned partition);
      if (enable != enabled[group] || partition != bound[group]) clear_counts(group);
      enabled[group] = enable;
      bound[group]   = partition;
    endfunction

    function automatic void clear_counts(input int unsigned group);
      accesses[group] = 0;
      sampled_accesses[group] = 0;
      for (int k = 0; k < LRU_MAX_WAYS; k++) begin
        hits[group][k] = 0;
        sampled_hits[group][k] = 0;
      end
    endfunction

    function automatic void clear_all();
      for (int g = 0; g < LRU_GROUPS; g++) begin
        stack[g].delete();
        clear_counts(g);
      end
    endfunction

    // A block reset clears the shadow tags and the bindings
    function automatic void block_reset();
      clear_all();
      for (int g = 0; g < LRU_GROUPS; g++) begin
        enabled[g] = 0;
        bound[g]   = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Accepted requests, in acceptance order, protocol faults excluded
    // -------------------------------------------------------------------------
    function automatic void observe(input logic [63:0] addr, input logic [7:0] user);
      int unsigned group;
      int unsigned index;
      logic [63:0] tag;
      int position;
      bit in_sample;
      group = int'(user[7:6]);
      if (!enabled[group] || int'(user[5:0]) != int'(bound[group])) return;
      index = global_set(addr);
      tag = tag_of(addr);
      in_sample = sampled(index);

      position = -1;
      if (stack[group].exists(index)) begin
        for (int k = 0; k < stack[group][index].size(); k++) begin
          if (stack[group][index][k] == tag) begin
            position = k;
            break;
          end
        end
      end

      if (counting) begin
        accesses[group]++;
        if (position >= 0) hits[group][position]++;
        if (in_sample) begin
          sampled_accesses[group]++;
          if (position >= 0) sampled_hits[group][position]++;
        end
      end

      if (position >= 0) stack[group][index].delete(position);
      stack[group][index].push_front(tag);
      if (stack[group][index].size() > int'(num_ways)) void'(stack[group][index].pop_back());
    endfunction

    // -------------------------------------------------------------------------
    // Curves
    // -------------------------------------------------------------------------
    // Misses with w ways, over every set
    function automatic longint unsigned misses(input int unsigned group, input int unsigned ways);
      longint unsigned total;
      total = accesses[group];
      for (int k = 0; k < int'(ways) && k < int'(num_ways); k++) total -= hits[group][k];
      return total;
    endfunction

    // Misses with w ways on the sampled sets, before scaling
    function automatic longint unsigned sampled_misses(input int unsigned group,
                                                       input int unsigned ways);
      longint unsigned total;
      total = sampled_accesses[group];
      for (int k = 0; k < int'(ways) && k < int'(num_ways); k++) total -= sampled_hits[group][k];
      return total;
    endfunction

  endclass

endpackage
