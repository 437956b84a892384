// =============================================================================
// hw_l2_ref_model.sv : transaction-level reference model of the cache
// =============================================================================

package hw_l2_ref_pkg;

  import hw_l2_ddr_pkg::*;

  localparam int REF_ADDR_W = 40;
  localparam int REF_LINE_W = REF_ADDR_W - 6;
  localparam int REF_IDS = 256;
  localparam int REF_MAX_PARTITIONS = 64;
  localparam int REF_SLOTS = 16;
  localparam int REF_VALUES = 128;
  localparam int REF_MAX_CONFIGS = 2048;
  localparam int REF_MERGE_AT = 256;

  localparam logic [1:0] REF_OKAY = 2'b00;
  localparam logic [1:0] REF_SLVERR = 2'b10;
  localparam logic [1:0] REF_DECERR = 2'b11;
  localparam logic [1:0] REF_BURST_FIXED = 2'b00;
  localparam logic [1:0] REF_BURST_RESERVED = 2'b11;
  localparam logic [2:0] REF_SIZE_LINE = 3'd6;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;

  // A line value with the bytes whose content is known
  typedef struct packed {
    line_data_t data;
    line_strb_t known;
  } value_t;

  // One serialization state of a line: its value, the pending writes already
  // applied and, per pending read, the values it could have seen so far
  // A write known while its line is loose. Writes accepted after the line
  // turned loose are in no value of the base, so once their B has been sent
  // every later read must see them.
  typedef struct {
    line_data_t      data;
    line_strb_t      strobes;
    bit              has_data;
    bit              after_entry;
    longint unsigned done_at;
  } loose_write_t;

  localparam longint unsigned LOOSE_PENDING = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct packed {
    logic [REF_SLOTS-1:0][REF_VALUES-1:0] seen;
    logic [REF_SLOTS-1:0]                 applied;
    logic [7:0]                           value;
  } config_t;

  // ===========================================================================
  // Per-line serialization tracker
  // ===========================================================================
  // Requests to one line that overlap in time (and are not ordered by AXI ID
  // rules) may take effect in any order, each atomic for the whole line. The
  // tracker keeps every serialization still consistent with what has been
  // observed, and a response that matches none is a violation.
  //
  // Past REF_MERGE_AT serializations, those with one value and one set of
  // applied writes are merged by the union of what their reads could have
  // seen. Past the value table, REF_MAX_CONFIGS or REF_SLOTS, the line turns
  // loose: each read is then checked alone against every whole-line value
  // that the overlapping writes allow it, and reads of one line are no longer
  // held to one common order. Both are counted.
  class hw_l2_ref_line;

    value_t                          values          [        $];
    config_t                         configs         [        $];
    bit                              dead            [        $];
    int                              by_node[int]                [$];

    bit                              write_valid     [REF_SLOTS];
    bit                              write_has_data  [REF_SLOTS];
    logic            [          7:0] write_id        [REF_SLOTS];
    line_data_t                      write_data      [REF_SLOTS];
    line_strb_t                      write_strobes   [REF_SLOTS];
    logic            [REF_SLOTS-1:0] write_preds     [REF_SLOTS];
    bit                              read_valid      [REF_SLOTS];

    bit                              loose;
    int unsigned                     untracked;
    int unsigned                     untracked_reads;

    // Loose state: the values the line may have held when it turned loose,
    // and every write known since, with a count of events on the line
    value_t                          loose_base      [        $];
    loose_write_t                    loose_writes    [        $];
    int                              loose_of_slot   [REF_SLOTS];
    longint unsigned                 read_at         [REF_SLOTS];
    longint unsigned                 event_count;
    string                           message;
    int unsigned                     merges;
    int unsigned                     loosenings;

    // Largest state seen on this line, for the test's report
    int unsigned                     peak_configs;
    int unsigned                     peak_values;
    int unsigned                     peak_reads;
    int unsigned                     peak_writes;

    function new(input value_t initial_value);
      config_t start;
      values.push_back(initial_value);
      merges = 0;
      loosenings = 0;
      peak_configs = 1;
      peak_values = 1;
      peak_reads = 0;
      peak_writes = 0;
      loose = 0;
      untracked = 0;
      untracked_reads = 0;
      event_count = 0;
      start = '0;
      configs.push_back(start);
      foreach (write_valid[i]) begin
        write_valid[i]   = 0;
        read_valid[i]    = 0;
        write_preds[i]   = '0;
        loose_of_slot[i] = -1;
      end
    endfunction

    function automatic bit idle();
      if (untracked != 0 || untracked_reads != 0) return 0;
      foreach (write_valid[i]) if (write_valid[i] || read_valid[i]) return 0;
      return 1;
    endfunction

    function automatic int configs_count();
      return configs.size();
    endfunction

    function automatic void note_in_flight();
      int unsigned reads;
      int unsigned writes;
      reads  = 0;
      writes = 0;
      foreach (write_valid[i]) begin
        if (read_valid[i]) reads++;
        if (write_valid[i]) writes++;
      end
      if (reads > peak_reads) peak_reads = reads;
      if (writes > peak_writes) peak_writes = writes;
    endfunction

    // -------------------------------------------------------------------------
    // Value table
    // -------------------------------------------------------------------------
    function automatic int value_index(input value_t value);
      foreach (values[i]) if (values[i] == value) return i;
      if (values.size() >= REF_VALUES) compact_values();
      if (values.size() >= REF_VALUES) return -1;
      values.push_back(value);
      if (values.size() > peak_values) peak_values = values.size();
      return values.size() - 1;
    endfunction

    function automatic value_t value_of(input config_t item);
      int index;
      index = int'(item.value);
      return values[index];
    endfunction

    // Drop values no serialization refers to
    function automatic void compact_values();
      bit used[REF_VALUES];
      int remap[REF_VALUES];
      value_t kept[$];
      foreach (used[i]) used[i] = 0;
      foreach (configs[c]) begin
        used[int'(configs[c].value)] = 1;
        for (int r = 0; r < REF_SLOTS; r++)
        for (int v = 0; v < REF_VALUES; v++) if (configs[c].seen[r][v]) used[v] = 1;
      end
      foreach (values[i]) begin
        remap[i] = -1;
        if (used[i]) begin
          remap[i] = kept.size();
          kept.push_back(values[i]);
        end
      end
      foreach (configs[c]) begin
        logic [REF_SLOTS-1:0][REF_VALUES-1:0] seen;
        seen = '0;
        for (int r = 0; r < REF_SLOTS; r++)
        for (int v = 0; v < REF_VALUES; v++) if (configs[c].seen[r][v]) seen[r][remap[v]] = 1'b1;
        configs[c].seen  = seen;
        configs[c].value = 8'(remap[int'(configs[c].value)]);
      end
      values = kept;
    endfunction

    // -------------------------------------------------------------------------
    // Serialization list, indexed by value and applied writes
    // -------------------------------------------------------------------------
    function automatic int node_of(input config_t item);
      return (int'(item.value) << REF_SLOTS) | int'(item.applied);
    endfunction

    function automatic void index_configs();
      by_node.delete();
      dead.delete();
      foreach (configs[c]) begin
        by_node[node_of(configs[c])].push_back(c);
        dead.push_back(0);
      end
    endfunction

    // Keep only the largest of serializations that differ in what reads saw
    function automatic void add_config(input config_t item);
      int node;
      node = node_of(item);
      if (by_node.exists(node)) begin
        foreach (by_node[node][i]) begin
          int c;
          c = by_node[node][i];
          if (!dead[c] && (item.seen & ~configs[c].seen) == '0) return;
        end
        foreach (by_node[node][i]) begin
          int c;
          c = by_node[node][i];
          if (!dead[c] && (configs[c].seen & ~item.seen) == '0) dead[c] = 1;
        end
      end
      configs.push_back(item);
      dead.push_back(0);
      by_node[node].push_back(configs.size() - 1);
      if (configs.size() > peak_configs) peak_configs = configs.size();
    endfunction

    function automatic int live_count();
      int count;
      count = 0;
      foreach (dead[c]) if (!dead[c]) count++;
      return count;
    endfunction

    function automatic void compact_configs();
      config_t kept[$];
      foreach (configs[c]) if (!dead[c]) kept.push_back(configs[c]);
      configs = kept;
      index_configs();
    endfunction

    function automatic void merge_configs();
      config_t merged [$];
      int      slot_of[int];
      foreach (configs[c]) begin
        int node;
        if (dead[c]) continue;
        node = node_of(configs[c]);
        if (slot_of.exists(node)) begin
          merged[slot_of[node]].seen = merged[slot_of[node]].seen | configs[c].seen;
        end else begin
          slot_of[node] = merged.size();
          merged.push_back(configs[c]);
        end
      end
      configs = merged;
      index_configs();
      merges++;
    endfunction

    // Rebuild a list of serializations through add_config
    function automatic void replace_configs(ref config_t list[$]);
      configs.delete();
      index_configs();
      foreach (list[i]) add_config(list[i]);
      compact_configs();
    endfunction

    // -------------------------------------------------------------------------
    // Loose mode
    // -------------------------------------------------------------------------
    function automatic longint unsigned next_event();
      event_count++;
      return event_count;
    endfunction

    // Every value of the table may be the line's value or one a read in
    // flight has seen, so all of them form the base
    function automatic void enter_loose();
      loose_base = values;
      loose_writes.delete();
      foreach (write_valid[w]) begin
        loose_of_slot[w] = -1;
        if (write_valid[w]) begin
          loose_write_t item;
          item.data        = write_data[w];
          item.strobes     = write_strobes[w];
          item.has_data    = write_has_data[w];
          item.after_entry = 0;
          item.done_at     = LOOSE_PENDING;
          loose_of_slot[w] = loose_writes.size();
          loose_writes.push_back(item);
        end
      end
      loose = 1;
      loosenings++;
    endfunction

    function automatic int loose_add_write(input bit has_data, input line_data_t data,
                                           input line_strb_t strobes);
      loose_write_t item;
      item.data        = data;
      item.strobes     = strobes;
      item.has_data    = has_data;
      item.after_entry = 1;
      item.done_at     = LOOSE_PENDING;
      loose_writes.push_back(item);
      return loose_writes.size() - 1;
    endfunction

    // A read accepted at event 'since' may return the base with any of the
    // known writes applied in any order, each whole, and must include every
    // write accepted while loose whose B preceded it. Writes are peeled from
    // the newest end: one that agrees with the data on every byte no newer
    // write covers may be the last applied, and peeling more never makes
    // another write fit less, so the greedy pass decides.
    function automatic bit loose_read_ok(input longint unsigned since, input line_data_t data,
                                         input line_strb_t compared);
      line_strb_t explained;
      bit         peeled    [$];
      bit         changed;
      explained = '0;
      foreach (loose_writes[i]) peeled.push_back(0);
      do begin
        changed = 0;
        foreach (loose_writes[i]) begin
          line_strb_t open;
          bit         fits;
          if (peeled[i] || !loose_writes[i].has_data) continue;
          open = loose_writes[i].strobes & ~explained & compared;
          fits = 1;
          for (int b = 0; b < LINE_BYTES; b++)
          if (open[b] && data[b*8+:8] != loose_writes[i].data[b*8+:8]) fits = 0;
          if (fits) begin
            peeled[i] = 1;
            explained |= loose_writes[i].strobes;
            changed = 1;
          end
        end
      end while (changed);

      foreach (loose_writes[i])
      if (loose_writes[i].has_data && loose_writes[i].after_entry &&
          loose_writes[i].done_at < since && (loose_writes[i].strobes & compared & ~explained) != '0)
        return 0;
      foreach (loose_base[v]) begin
        bit match;
        match = 1;
        for (int b = 0; b < LINE_BYTES; b++)
        if (compared[b] && !explained[b] && loose_base[v].known[b] &&
            data[b*8+:8] != loose_base[v].data[b*8+:8])
          match = 0;
        if (match) return 1;
      end
      return 0;
    endfunction

    // Apply writes to a value in the given order
    function automatic value_t apply_in_order(input value_t start, ref loose_write_t list[$],
                                              ref int order[$]);
      value_t value;
      value = start;
      foreach (order[k]) begin
        value.data  = merge_line(value.data, list[order[k]].data, list[order[k]].strobes);
        value.known = value.known | list[order[k]].strobes;
      end
      return value;
    endfunction

    // Every value the line may end with once the known writes have all
    // taken effect: one per order of up to five writes over each base value,
    // or, when every write covers the whole line, the data of each write
    function automatic bit final_values(ref value_t finals[$]);
      loose_write_t written[$];
      bit           whole;
      finals.delete();
      whole = 1;
      foreach (loose_writes[i]) begin
        if (!loose_writes[i].has_data) continue;
        written.push_back(loose_writes[i]);
        if (loose_writes[i].strobes != '1) whole = 0;
      end
      if (written.size() == 0) begin
        foreach (loose_base[v]) finals.push_back(loose_base[v]);
      end else if (whole) begin
        foreach (written[i]) finals.push_back('{data: written[i].data, known: '1});
      end else if (written.size() <= 5) begin
        int order[$];
        int count[$];
        int k;
        foreach (written[i]) begin
          order.push_back(i);
          count.push_back(0);
        end
        foreach (loose_base[v]) finals.push_back(apply_in_order(loose_base[v], written, order));

        // Every other order, by Heap's method
        k = 1;
        while (k < written.size()) begin
          if (count[k] < k) begin
            int other;
            int swap;
            other = (k % 2 == 0) ? 0 : count[k];
            swap = order[other];
            order[other] = order[k];
            order[k] = swap;
            foreach (loose_base[v]) finals.push_back(apply_in_order(loose_base[v], written, order));
            count[k]++;
            k = 1;
          end else begin
            count[k] = 0;
            k++;
          end
        end
      end else begin
        return 0;
      end

      // Distinct values only, and no more than the table holds
      begin
        value_t distinct[$];
        foreach (finals[i]) begin
          bit seen;
          seen = 0;
          foreach (distinct[d]) if (distinct[d] == finals[i]) seen = 1;
          if (!seen) distinct.push_back(finals[i]);
        end
        finals = distinct;
      end
      return finals.size() <= REF_VALUES;
    endfunction

    // Once nothing is in flight the line is exact again, with one
    // serialization per value it may end with. Past five partial writes, a
    // byte that no known write covers keeps the base where every base value
    // agrees, a byte that exactly one write covers holds that write's data,
    // and a byte that two or more writes cover is unknown until written
    // again, because section 6.3 leaves their order open.
    function automatic void leave_loose_when_idle();
      value_t      finals[         $];
      config_t     only;
      int unsigned covers[LINE_BYTES];
      if (!loose || !idle()) return;
      if (!final_values(finals)) begin
        value_t value;
        value = loose_base[0];
        foreach (covers[b]) covers[b] = 0;
        foreach (loose_writes[i]) begin
          if (!loose_writes[i].has_data) continue;
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (!loose_writes[i].strobes[b]) continue;
            covers[b]++;
            value.data[b*8+:8] = loose_writes[i].data[b*8+:8];
            value.known[b] = 1'b1;
          end
        end
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (covers[b] > 1) value.known[b] = 1'b0;
          if (covers[b] == 0)
            foreach (loose_base[v])
            if (loose_base[v].known[b] != value.known[b] ||
                loose_base[v].data[b*8+:8] != value.data[b*8+:8])
              value.known[b] = 1'b0;
        end
        finals.delete();
        finals.push_back(value);
      end
      values = finals;
      configs.delete();
      foreach (finals[v]) begin
        only = '0;
        only.value = 8'(v);
        configs.push_back(only);
      end
      index_configs();
      loose_base.delete();
      loose_writes.delete();
      foreach (loose_of_slot[w]) loose_of_slot[w] = -1;
      loose = 0;
    endfunction

    // The bytes are cleared in every stored value, so every serialization and
    // every read in flight stops checking them. This needs no free entry in
    // the value table. Writes already applied in a serialization may still
    // land after the loss, so with requests in flight it counts as loosening.
    function automatic void forget_bytes(input line_strb_t bytes);
      foreach (values[v]) values[v].known = values[v].known & ~bytes;
      foreach (loose_base[v]) loose_base[v].known = loose_base[v].known & ~bytes;
      if (!idle() && !loose) loosenings++;
    endfunction

    // -------------------------------------------------------------------------
    // Serializations reachable by applying pending writes
    // -------------------------------------------------------------------------
    function automatic void close();
      int index;
      int merge_at;
      if (loose) return;
      index_configs();
      index = 0;
      merge_at = REF_MERGE_AT;
      while (index < configs.size()) begin
        if (!dead[index]) begin
          for (int w = 0; w < REF_SLOTS; w++) begin
            config_t base;
            base = configs[index];
            if (write_valid[w] && write_has_data[w] && !base.applied[w] &&
                (write_preds[w] & ~base.applied) == '0) begin
              config_t next;
              value_t value;
              int slot;
              value = value_of(base);
              value.data = merge_line(value.data, write_data[w], write_strobes[w]);
              value.known = value.known | write_strobes[w];
              slot = value_index(value);
              if (slot < 0) begin
                enter_loose();
                return;
              end
              next = configs[index];
              next.value = 8'(slot);
              next.applied[w] = 1'b1;
              for (int r = 0; r < REF_SLOTS; r++) if (read_valid[r]) next.seen[r][slot] = 1'b1;
              add_config(next);
            end
          end
        end
        index++;
        if (live_count() > merge_at) begin
          merge_configs();
          if (configs.size() > REF_MAX_CONFIGS) begin
            enter_loose();
            return;
          end
          // Merge again only once the list has doubled. A merge that leaves
          // more than the threshold would otherwise repeat forever at index 0.
          merge_at = configs.size() > REF_MERGE_AT / 2 ? 2 * configs.size() : REF_MERGE_AT;
          index = 0;
        end
      end
      compact_configs();
    endfunction

    // -------------------------------------------------------------------------
    // Requests
    // -------------------------------------------------------------------------
    function automatic int add_write(input logic [7:0] id);
      int slot;
      slot = -1;
      foreach (write_valid[i]) if (!write_valid[i] && slot < 0) slot = i;
      if (slot < 0) return -1;
      write_valid[slot] = 1;
      note_in_flight();
      write_has_data[slot] = 0;
      write_id[slot] = id;
      write_preds[slot] = '0;
      if (loose) loose_of_slot[slot] = loose_add_write(0, '0, '0);
      // Same-ID writes to one line take effect in acceptance order
      foreach (write_valid[i])
      if (write_valid[i] && i != slot && write_id[i] == id) write_preds[slot][i] = 1'b1;
      foreach (configs[c]) configs[c].applied[slot] = 1'b0;
      return slot;
    endfunction

    function automatic void set_write_data(input int slot, input line_data_t data,
                                           input line_strb_t strobes);
      write_data[slot] = data;
      write_strobes[slot] = strobes;
      write_has_data[slot] = 1;
      if (loose) begin
        loose_writes[loose_of_slot[slot]].data     = data;
        loose_writes[loose_of_slot[slot]].strobes  = strobes;
        loose_writes[loose_of_slot[slot]].has_data = 1;
      end else begin
        close();
      end
    endfunction

    function automatic int add_read();
      int slot;
      slot = -1;
      foreach (read_valid[i]) if (!read_valid[i] && slot < 0) slot = i;
      if (slot < 0) return -1;
      read_valid[slot] = 1;
      read_at[slot] = next_event();
      note_in_flight();
      foreach (configs[c]) begin
        configs[c].seen[slot] = '0;
        configs[c].seen[slot][int'(configs[c].value)] = 1'b1;
      end
      // Writes still to come may land before the read looks
      close();
      return slot;
    endfunction

    // The write's B: keep the serializations where it has taken effect
    function automatic bit complete_write(input int slot);
      config_t kept[$];
      bit ok;
      ok = 1;
      if (loose) begin
        loose_writes[loose_of_slot[slot]].done_at = next_event();
        loose_of_slot[slot] = -1;
        write_valid[slot] = 0;
        foreach (write_preds[i]) write_preds[i][slot] = 1'b0;
        leave_loose_when_idle();
        return 1;
      end
      foreach (configs[c]) begin
        if (configs[c].applied[slot]) begin
          config_t item;
          item = configs[c];
          item.applied[slot] = 1'b0;
          kept.push_back(item);
        end
      end
      write_valid[slot] = 0;
      foreach (write_preds[i]) write_preds[i][slot] = 1'b0;
      if (kept.size() == 0) begin
        message = "B sent for a write that cannot have taken effect";
        foreach (configs[c]) configs[c].applied[slot] = 1'b0;
        ok = 0;
      end else begin
        replace_configs(kept);
      end
      close();
      return ok;
    endfunction

    // Remove a write without judging it
    function automatic void drop_write(input int slot);
      config_t kept[$];
      if (loose) begin
        loose_writes[loose_of_slot[slot]].has_data = 0;
        loose_of_slot[slot] = -1;
      end
      foreach (configs[c]) begin
        config_t item;
        item = configs[c];
        item.applied[slot] = 1'b0;
        if (!configs[c].applied[slot]) kept.push_back(item);
      end
      if (kept.size() != 0) replace_configs(kept);
      write_valid[slot] = 0;
      foreach (write_preds[i]) write_preds[i][slot] = 1'b0;
      leave_loose_when_idle();
    endfunction

    // A write beyond REF_SLOTS turns the line loose until it has completed.
    // It is known by its index among the loose writes.
    function automatic int add_untracked_write();
      untracked++;
      if (!loose) enter_loose();
      return loose_add_write(0, '0, '0);
    endfunction

    function automatic void untracked_write_data(input int index, input line_data_t data,
                                                 input line_strb_t strobes);
      loose_writes[index].data     = data;
      loose_writes[index].strobes  = strobes;
      loose_writes[index].has_data = 1;
    endfunction

    function automatic void complete_untracked_write(input int index, input bit applied);
      if (applied) loose_writes[index].done_at = next_event();
      else loose_writes[index].has_data = 0;
      if (untracked != 0) untracked--;
      leave_loose_when_idle();
    endfunction

    // A read beyond REF_SLOTS turns the line loose and is checked there
    function automatic longint unsigned add_untracked_read();
      untracked_reads++;
      if (!loose) enter_loose();
      return next_event();
    endfunction

    function automatic bit complete_untracked_read(
        input longint unsigned since, input line_data_t data, input line_strb_t compared,
        input bit check_data);
      bit ok;
      ok = !check_data || loose_read_ok(since, data, compared);
      if (untracked_reads != 0) untracked_reads--;
      if (!ok) message = "read data is no whole-line order of the writes to its line";
      leave_loose_when_idle();
      return ok;
    endfunction

    // The read's data: keep the serializations in which it could see it
    function automatic bit complete_read(input int slot, input line_data_t data,
                                         input line_strb_t compared, input bit check_data);
      config_t kept[$];
      if (loose) begin
        bit ok;
        ok = !check_data || loose_read_ok(read_at[slot], data, compared);
        read_valid[slot] = 0;
        if (!ok) message = "read data is no whole-line order of the writes to its line";
        leave_loose_when_idle();
        return ok;
      end
      foreach (configs[c]) begin
        bit match;
        match = !check_data;
        for (int v = 0; v < values.size() && !match; v++) begin
          if (configs[c].seen[slot][v]) begin
            line_strb_t bytes;
            bytes = values[v].known & compared;
            match = 1;
            for (int b = 0; b < LINE_BYTES; b++)
            if (bytes[b] && data[b*8+:8] != values[v].data[b*8+:8]) match = 0;
          end
        end
        if (match) begin
          config_t item;
          item = configs[c];
          item.seen[slot] = '0;
          kept.push_back(item);
        end
      end
      read_valid[slot] = 0;
      if (kept.size() == 0) begin
        message = "read data matches no order of the writes to its line";
        foreach (configs[c]) configs[c].seen[slot] = '0;
        leave_loose_when_idle();
        return 0;
      end
      replace_configs(kept);
      leave_loose_when_idle();
      return 1;
    endfunction

    // Block reset: requests in flight may or may not have taken effect
    function automatic void abandon();
      config_t kept[$];
      foreach (configs[c]) begin
        config_t item;
        item = configs[c];
        item.applied = '0;
        item.seen = '0;
        kept.push_back(item);
      end
      foreach (write_valid[i]) begin
        write_valid[i] = 0;
        read_valid[i]  = 0;
        write_preds[i] = '0;
      end
      if (loose) begin
        // Requests in flight may or may not have taken effect
        value_t     value;
        line_strb_t unsure;
        unsure = '0;
        foreach (loose_writes[i]) if (loose_writes[i].has_data) unsure |= loose_writes[i].strobes;
        value = loose_base[0];
        foreach (loose_base[v])
        for (int b = 0; b < LINE_BYTES; b++)
        if (loose_base[v].known[b] != value.known[b] ||
            loose_base[v].data[b*8+:8] != value.data[b*8+:8])
          unsure[b] = 1'b1;
        value.known = value.known & ~unsure;
        values.delete();
        values.push_back(value);
        kept.delete();
        kept.push_back('0);
        loose_base.delete();
        loose_writes.delete();
      end
      foreach (loose_of_slot[w]) loose_of_slot[w] = -1;
      replace_configs(kept);
      loose = 0;
      untracked = 0;
      untracked_reads = 0;
    endfunction

    // Memory lost a write-back of the line: its bytes are unknown from now on
    function automatic void forget();
      forget_bytes('1);
    endfunction

    // Every value the line may hold once nothing is in flight
    function automatic void possible_values(ref value_t list[$]);
      list.delete();
      foreach (configs[c]) begin
        bit found;
        found = 0;
        foreach (list[i]) if (list[i] == value_of(configs[c])) found = 1;
        if (!found) list.push_back(value_of(configs[c]));
      end
    endfunction

  endclass

  // ===========================================================================
  // Block model
  // ===========================================================================
  typedef enum int {
    KIND_READ,
    KIND_WRITE
  } kind_t;

  typedef struct {
    kind_t                 kind;
    logic [7:0]            id;
    logic [REF_ADDR_W-1:0] addr;
    logic [REF_LINE_W-1:0] line;
    int unsigned           beats;
    int unsigned           beats_done;
    bit                    protocol_error;
    int                    slot;
    longint unsigned       accepted_at;
    int unsigned           partition;
    int unsigned           group;
    bit                    data_done;
    bit                    responded;
    // Past REF_SLOTS: a write's index among its line's loose writes, and a
    // read's event of acceptance
    int                    loose_index;
    longint unsigned       loose_since;
  } request_t;

  typedef struct {
    longint unsigned time_stamp;
    logic [1:0]      resp;
  } memory_error_t;

  class hw_l2_ref_model;

    // -------------------------------------------------------------------------
    // Configuration given by the test
    // -------------------------------------------------------------------------
    int unsigned num_partitions;
    int unsigned num_ways;
    logic [15:0] part_mask[REF_MAX_PARTITIONS];
    bit latency_class[REF_MAX_PARTITIONS];
    // A memory read error counts for reads accepted up to this many cycles
    // after it, because such a read can merge into the failed miss
    longint unsigned error_window;

    // -------------------------------------------------------------------------
    // State
    // -------------------------------------------------------------------------
    hw_l2_ref_line lines[logic [REF_LINE_W-1:0]];
    line_data_t preloaded[logic [REF_LINE_W-1:0]];
    request_t requests[int];
    int read_order[REF_IDS][$];
    int write_order[REF_IDS][$];
    int awaiting_data[$];
    line_data_t early_data[$];
    line_strb_t early_strobes[$];
    memory_error_t read_errors[logic [REF_LINE_W-1:0]][$];
    bit written[logic [REF_LINE_W-1:0]];
    int next_handle;
    int burst_handle;

    // Verdicts
    int unsigned violations;
    int unsigned responses_checked;
    int unsigned wlast_seen;
    string last_message;

    // Per-partition request counts (occupancy and monitors are added here)
    longint unsigned accepted_count[REF_MAX_PARTITIONS];

    // Full-cache LRU stacks of the monitor groups, set up by tests that use them
    hw_l2_ref_lru_pkg::hw_l2_ref_lru lru;

    function new(input int unsigned partitions = 64, input int unsigned ways = 16);
      num_partitions = partitions;
      num_ways = ways;
      error_window = 512;
      for (int p = 0; p < REF_MAX_PARTITIONS; p++) begin
        part_mask[p] = 16'((1 << ways) - 1);
        latency_class[p] = 0;
        accepted_count[p] = 0;
      end
      next_handle = 0;
      burst_handle = -1;
      violations = 0;
      responses_checked = 0;
      wlast_seen = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Configuration and memory back door
    // -------------------------------------------------------------------------
    function automatic void set_mask(input int unsigned partition, input logic [15:0] mask);
      part_mask[partition] = mask;
    endfunction

    function automatic void set_latency_class(input int unsigned partition, input bit value);
      latency_class[partition] = value;
    endfunction

    // Content of a line before any write, as memory holds it
    function automatic void preload(input logic [REF_LINE_W-1:0] line, input line_data_t data);
      preloaded[line] = data;
    endfunction

    function automatic hw_l2_ref_line line_of(input logic [REF_LINE_W-1:0] line);
      if (!lines.exists(line)) begin
        value_t start;
        start.data  = preloaded.exists(line) ? preloaded[line] : default_line(64'(line));
        start.known = '1;
        lines[line] = new(start);
      end
      return lines[line];
    endfunction

    // -------------------------------------------------------------------------
    // Verdict helpers
    // -------------------------------------------------------------------------
    function automatic bit violation(input string text);
      violations++;
      last_message = text;
      return 0;
    endfunction

    function automatic bit protocol_error(input logic [7:0] len, input logic [2:0] size,
                                          input logic [1:0] burst, input logic [7:0] user);
      return len != 0 || size != REF_SIZE_LINE || burst == REF_BURST_FIXED ||
             burst == REF_BURST_RESERVED || int'(user[5:0]) >= int'(num_partitions);
    endfunction

    function automatic int new_request(input kind_t kind, input logic [7:0] id,
                                       input logic [REF_ADDR_W-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst,
                                       input logic [7:0] user, input longint unsigned now);
      request_t request;
      int handle;
      request.kind = kind;
      request.id = id;
      request.addr = addr;
      request.line = addr[REF_ADDR_W-1:6];
      request.beats = int'(len) + 1;
      request.beats_done = 0;
      request.protocol_error = protocol_error(len, size, burst, user);
      request.slot = -1;
      request.accepted_at = now;
      request.partition = int'(user[5:0]);
      request.group = int'(user[7:6]);
      request.data_done = 0;
      request.responded = 0;
      request.loose_index = -1;
      request.loose_since = 0;
      handle = next_handle++;
      requests[handle] = request;
      if (!request.protocol_error) accepted_count[request.partition]++;
      if (!request.protocol_error && lru != null) lru.observe(64'(addr), user);
      return handle;
    endfunction

    // -------------------------------------------------------------------------
    // Acceptance (AR and AW handshakes, in acceptance order)
    // -------------------------------------------------------------------------
    function automatic bit accept_read(input logic [7:0] id, input logic [REF_ADDR_W-1:0] addr,
                                       input logic [7:0] len, input logic [2:0] size,
                                       input logic [1:0] burst, input logic [7:0] user,
                                       input longint unsigned now);
      int handle;
      handle = new_request(KIND_READ, id, addr, len, size, burst, user, now);
      read_order[id].push_back(handle);
      if (!requests[handle].protocol_error) begin
        hw_l2_ref_line state;
        state = line_of(requests[handle].line);
        // A read past the model's slots is checked with the line loose
        requests[handle].slot = state.add_read();
        if (requests[handle].slot < 0) requests[handle].loose_since = state.add_untracked_read();
      end
      return 1;
    endfunction

    function automatic bit accept_write(input logic [7:0] id, input logic [REF_ADDR_W-1:0] addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [7:0] user,
                                        input longint unsigned now);
      int handle;
      bit ok;
      handle = new_request(KIND_WRITE, id, addr, len, size, burst, user, now);
      write_order[id].push_back(handle);
      awaiting_data.push_back(handle);
      ok = 1;
      if (!requests[handle].protocol_error) begin
        hw_l2_ref_line state;
        state = line_of(requests[handle].line);
        requests[handle].slot = state.add_write(id);
        written[requests[handle].line] = 1;
        if (requests[handle].slot < 0) requests[handle].loose_index = state.add_untracked_write();
      end
      if (!pair_data()) ok = 0;
      return ok;
    endfunction

    // W beats follow AW order and may come ahead of their AW
    // WLAST is taken for the record only, because the block counts AxLEN + 1
    // beats and does not check it
    function automatic bit write_data(input line_data_t data, input line_strb_t strobes,
                                      input bit last);
      if (last) wlast_seen++;
      early_data.push_back(data);
      early_strobes.push_back(strobes);
      return pair_data();
    endfunction

    function automatic bit pair_data();
      bit ok;
      ok = 1;
      while (awaiting_data.size() > 0 && early_data.size() > 0) begin
        int handle;
        line_data_t data;
        line_strb_t strobes;
        handle = awaiting_data[0];
        data = early_data.pop_front();
        strobes = early_strobes.pop_front();
        requests[handle].beats_done++;
        if (requests[handle].beats_done == requests[handle].beats) begin
          void'(awaiting_data.pop_front());
          requests[handle].data_done  = 1;
          requests[handle].beats_done = 0;
          if (requests[handle].responded) begin
            requests.delete(handle);
          end else if (!requests[handle].protocol_error) begin
            hw_l2_ref_line state;
            state = line_of(requests[handle].line);
            if (requests[handle].slot < 0)
              state.untracked_write_data(requests[handle].loose_index, data, strobes);
            else state.set_write_data(requests[handle].slot, data, strobes);
          end
        end
      end
      return ok;
    endfunction

    // -------------------------------------------------------------------------
    // Memory side notes
    // -------------------------------------------------------------------------
    function automatic void note_memory_read_error(
        input logic [REF_LINE_W-1:0] line, input logic [1:0] resp, input longint unsigned now);
      memory_error_t item;
      item.time_stamp = now;
      item.resp = resp;
      read_errors[line].push_back(item);
    endfunction

    // The bytes a failed write-back carried are unknown until written again
    function automatic void note_memory_write_error(input logic [REF_LINE_W-1:0] line,
                                                    input line_strb_t strobes);
      hw_l2_ref_line state;
      state = line_of(line);
      state.forget_bytes(strobes);
    endfunction

    // An invalidate drops the dirty data of a line in its scope, so every
    // byte is unknown until written again
    function automatic void note_invalidate(input logic [REF_LINE_W-1:0] line);
      hw_l2_ref_line state;
      state = line_of(line);
      state.forget();
    endfunction

    // A read of a line with an uncorrectable data error may get SLVERR
    function automatic void note_data_error(input logic [REF_LINE_W-1:0] line,
                                            input longint unsigned now);
      note_memory_read_error(line, REF_SLVERR, now);
    endfunction

    // Reset of the block: requests in flight are dropped and may or may not
    // have taken effect. Dirty lines held by the cache are lost with the tags,
    // so every line written since the model started becomes unknown.
    function automatic void block_reset();
      foreach (lines[line]) begin
        lines[line].abandon();
        if (written.exists(line)) lines[line].forget();
      end
      requests.delete();
      for (int id = 0; id < REF_IDS; id++) begin
        read_order[id].delete();
        write_order[id].delete();
      end
      awaiting_data.delete();
      burst_handle = -1;
      early_data.delete();
      early_strobes.delete();
      if (lru != null) lru.block_reset();
    endfunction

    function automatic bit memory_error_allows(input int handle, input logic [1:0] resp,
                                               input longint unsigned now);
      logic [REF_LINE_W-1:0] line;
      longint unsigned earliest;
      line = requests[handle].line;
      earliest = requests[handle].accepted_at > error_window ?
          requests[handle].accepted_at - error_window : 0;
      if (!read_errors.exists(line)) return 0;
      foreach (read_errors[line][i]) begin
        if (read_errors[line][i].resp == resp && read_errors[line][i].time_stamp >= earliest &&
            read_errors[line][i].time_stamp <= now)
          return 1;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Responses (R and B handshakes)
    // -------------------------------------------------------------------------
    function automatic bit read_beat(input logic [7:0] id, input line_data_t data,
                                     input logic [1:0] resp, input bit last,
                                     input longint unsigned now);
      int handle;
      bit ok;
      responses_checked++;
      if (read_order[id].size() == 0)
        return violation($sformatf("R beat of ID %0h with no read outstanding", id));
      handle = read_order[id][0];
      ok = 1;

      // The beats of a multi-beat error response are not interleaved
      if (burst_handle >= 0 && burst_handle != handle)
        ok = violation(
            $sformatf(
                "R beat of ID %0h inside the multi-beat response of ID %0h",
                id,
                requests[burst_handle].id)
        );
      requests[handle].beats_done++;
      burst_handle = requests[handle].beats_done < requests[handle].beats ? handle : -1;

      if (last != (requests[handle].beats_done == requests[handle].beats))
        ok = violation(
            $sformatf(
                "RLAST %0b on beat %0d of a %0d-beat read of ID %0h",
                last,
                requests[handle].beats_done,
                requests[handle].beats,
                id)
        );
      if (requests[handle].protocol_error) begin
        if (resp != REF_SLVERR)
          ok = violation($sformatf("read of ID %0h with a protocol error answered %0d", id, resp));
        if (data != '0)
          ok = violation($sformatf("read of ID %0h with a protocol error has nonzero data", id));
      end else if (resp != REF_OKAY) begin
        hw_l2_ref_line state;
        if (!memory_error_allows(handle, resp, now))
          ok = violation(
              $sformatf(
                  "read of ID %0h line %0h answered %0d without a memory error",
                  id,
                  requests[handle].line,
                  resp)
          );
        state = line_of(requests[handle].line);
        if (requests[handle].slot >= 0)
          void'(state.complete_read(requests[handle].slot, data, '0, 0));
        else void'(state.complete_untracked_read(requests[handle].loose_since, data, '0, 0));
      end else begin
        hw_l2_ref_line state;
        bit            fits;
        state = line_of(requests[handle].line);
        if (requests[handle].slot >= 0)
          fits = state.complete_read(requests[handle].slot, data, '1, 1);
        else fits = state.complete_untracked_read(requests[handle].loose_since, data, '1, 1);
        if (!fits)
          ok = violation(
              $sformatf("read of ID %0h line %0h: %s", id, requests[handle].line, state.message)
          );
      end
      if (requests[handle].beats_done >= requests[handle].beats) begin
        void'(read_order[id].pop_front());
        requests.delete(handle);
      end
      return ok;
    endfunction

    function automatic bit write_response(input logic [7:0] id, input logic [1:0] resp);
      int handle;
      bit ok;
      responses_checked++;
      if (write_order[id].size() == 0)
        return violation($sformatf("B of ID %0h with no write outstanding", id));
      handle = write_order[id].pop_front();
      ok = 1;
      if (!requests[handle].data_done) begin
        // The write can no longer be judged, and its data is dropped on arrival
        ok = violation($sformatf("B of ID %0h before its W data", id));
        if (!requests[handle].protocol_error) begin
          hw_l2_ref_line state;
          state = line_of(requests[handle].line);
          if (requests[handle].slot < 0)
            state.complete_untracked_write(requests[handle].loose_index, 0);
          else state.drop_write(requests[handle].slot);
        end
        requests[handle].responded = 1;
        return ok;
      end
      if (requests[handle].protocol_error) begin
        if (resp != REF_SLVERR)
          ok = violation($sformatf("write of ID %0h with a protocol error answered %0d", id, resp));
      end else begin
        hw_l2_ref_line state;
        if (resp != REF_OKAY)
          ok = violation(
              $sformatf("write of ID %0h line %0h answered %0d", id, requests[handle].line, resp)
          );
        state = line_of(requests[handle].line);
        if (requests[handle].slot < 0)
          state.complete_untracked_write(requests[handle].loose_index, 1);
        else if (!state.complete_write(requests[handle].slot))
          ok = violation(
              $sformatf("write of ID %0h line %0h: %s", id, requests[handle].line, state.message)
          );
      end
      requests.delete(handle);
      return ok;
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------
    function automatic int unsigned outstanding();
      return requests.num();
    endfunction

    // Times the serializations of a line were merged or dropped (checks made
    // looser), for the test's report
    function automatic int unsigned merges();
      int unsigned total;
      total = 0;
      foreach (lines[line]) total += lines[line].merges;
      return total;
    endfunction

    function automatic int unsigned loosenings();
      int unsigned total;
      total = 0;
      foreach (lines[line]) total += lines[line].loosenings;
      return total;
    endfunction

    // Largest state of any one line: serializations, values, reads and
    // writes in flight
    function automatic string peaks();
      int unsigned configs_most;
      int unsigned values_most;
      int unsigned reads_most;
      int unsigned writes_most;
      configs_most = 0;
      values_most  = 0;
      reads_most   = 0;
      writes_most  = 0;
      foreach (lines[line]) begin
        if (lines[line].peak_configs > configs_most) configs_most = lines[line].peak_configs;
        if (lines[line].peak_values > values_most) values_most = lines[line].peak_values;
        if (lines[line].peak_reads > reads_most) reads_most = lines[line].peak_reads;
        if (lines[line].peak_writes > writes_most) writes_most = lines[line].peak_writes;
      end
      return $sformatf(
          "%0d serializations, %0d values, %0d reads and %0d writes in flight",
          configs_most,
          values_most,
          reads_most,
          writes_most
      );
    endfunction

    // Values a line may hold when nothing is in flight
    function automatic void line_values(input logic [REF_LINE_W-1:0] line, ref value_t list[$]);
      hw_l2_ref_line state;
      state = line_of(line);
      state.possible_values(list);
    endfunction

    // True when memory's copy of a line is one of the values the model allows
    function automatic bit memory_matches(input logic [REF_LINE_W-1:0] line,
                                          input line_data_t data);
      value_t list[$];
      line_values(line, list);
      foreach (list[i]) begin
        bit match;
        match = 1;
        for (int b = 0; b < LINE_BYTES; b++)
        if (list[i].known[b] && data[b*8+:8] != list[i].data[b*8+:8]) match = 0;
        if (match) return 1;
      end
      return 0;
    endfunction

  endclass

endpackage
