// =============================================================================
// hw_l2_traffic_pkg.sv : upstream transactions and per-core generators
// =============================================================================

package hw_l2_traffic_pkg;

  localparam int LINE_BYTES = 64;
  localparam int MAX_DATA_W = 512;
  localparam int MAX_STRB_W = 64;

  typedef enum int {
    PATTERN_LOOP,
    PATTERN_ZIPF,
    PATTERN_STREAM
  } pattern_e;

  // Illegal request kinds, one bit each in a core's error mask
  localparam int ERROR_LEN = 1;
  localparam int ERROR_SIZE = 2;
  localparam int ERROR_FIXED = 4;
  localparam int ERROR_PARTITION = 8;

  // ===========================================================================
  // One upstream request and its response
  // ===========================================================================
  class hw_l2_axi_txn;
    int unsigned                  serial;
    int                           core;
    bit                           write;
    bit          [           7:0] id;
    bit          [          63:0] addr;
    bit          [           7:0] len;
    bit          [           2:0] size;
    bit          [           1:0] burst;
    bit                           lock;
    bit          [           7:0] user;
    int                           error_kind;
    bit          [MAX_DATA_W-1:0] wdata         [$];
    bit          [MAX_STRB_W-1:0] wstrb         [$];
    longint                       present_cycle;
    longint                       accept_cycle;
    longint                       done_cycle;
    int unsigned                  accept_index;
    bit          [MAX_DATA_W-1:0] rdata         [$];
    bit          [           1:0] resp          [$];

    function int partition();
      return int'(user[5:0]);
    endfunction

    function bit legal();
      return error_kind == 0;
    endfunction

    function string image();
      return $sformatf(
          "%s id=0x%0h addr=0x%0h len=%0d size=%0d burst=%0d lock=%0d user=0x%0h",
          write ? "AW" : "AR",
          id,
          addr,
          len,
          size,
          burst,
          lock,
          user
      );
    endfunction
  endclass

  // ===========================================================================
  // Traffic of one core
  // ===========================================================================
  class hw_l2_core_gen;
    int                        core;
    int                        partitions           [$];
    bit                        latency_class;
    int unsigned               rate_pct                  = 50;
    int unsigned               read_pct                  = 60;
    int unsigned               max_outstanding           = 16;
    int unsigned               outstanding;
    int unsigned               loop_weight               = 1;
    int unsigned               zipf_weight               = 1;
    int unsigned               stream_weight             = 1;
    int unsigned               loop_lines                = 64;
    int unsigned               zipf_lines                = 256;
    int unsigned               stream_stride             = 1;
    int unsigned               id_base;
    int unsigned               id_count                  = 4;
    int unsigned               lock_pct                  = 0;
    int unsigned               partial_strobe_pct        = 30;
    int unsigned               error_pct                 = 0;
    int unsigned               error_mask                = ERROR_LEN | ERROR_SIZE | ERROR_FIXED;
    int unsigned               error_len_max             = 7;
    int unsigned               num_partitions            = 64;
    int unsigned               addr_width                = 40;
    bit                        enabled                   = 1'b1;
    bit                        reserved_burst            = 1'b1;

    hw_l2_axi_txn              head;
    hw_l2_axi_txn              directed             [$];

    protected int unsigned     loop_position[int];
    protected longint unsigned stream_position[int];
    protected int unsigned     zipf_cdf             [$];
    protected int unsigned     zipf_total;

    function new(int core_index);
      core    = core_index;
      id_base = core_index * 16;
      partitions.push_back(core_index);
    endfunction

    // Zipf (exponent 1) over zipf_lines ranks, as a cumulative table
    function void build_zipf();
      zipf_cdf.delete();
      zipf_total = 0;
      for (int rank = 1; rank <= int'(zipf_lines); rank++) begin
        zipf_total += 1_000_000 / rank;
        zipf_cdf.push_back(zipf_total);
      end
    endfunction

    function int unsigned zipf_rank();
      int unsigned draw;
      int low, high, middle;
      if (zipf_cdf.size() != int'(zipf_lines)) build_zipf();
      draw = $urandom % zipf_total;
      low  = 0;
      high = zipf_cdf.size() - 1;
      while (low < high) begin
        middle = (low + high) / 2;
        if (zipf_cdf[middle] > draw) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction

    // Each core and partition works in its own region
    function bit [63:0] region(int partition_index);
      bit [63:0] base;
      base = (64'(partition_index & 63) << (addr_width - 7)) | (64'(core & 7) << (addr_width - 10));
      return base;
    endfunction

    function bit [63:0] next_line_addr(int partition_index);
      int unsigned total;
      int unsigned draw;
      bit [63:0] line;
      total = loop_weight + zipf_weight + stream_weight;
      draw  = (total == 0) ? 0 : $urandom % total;
      if (draw < loop_weight) begin
        if (!loop_position.exists(partition_index)) loop_position[partition_index] = 0;
        line = 64'h1_0000 + 64'(loop_position[partition_index]);
        loop_position[partition_index] = (loop_position[partition_index] + 1) % loop_lines;
      end else if (draw < loop_weight + zipf_weight) begin
        // scatter the ranks over the lines
        line = 64'h2_0000 + ((zipf_rank() * 64'd97) % 64'(zipf_lines));
      end else begin
        if (!stream_position.exists(partition_index)) stream_position[partition_index] = 0;
        line = 64'h10_0000 + stream_position[partition_index];
        stream_position[partition_index] += 64'(stream_stride);
      end
      return region(partition_index) + (line << 6);
    endfunction

    function bit [MAX_DATA_W-1:0] random_data();
      bit [MAX_DATA_W-1:0] data;
      for (int word = 0; word < MAX_DATA_W / 32; word++) data[word*32+:32] = $urandom;
      return data;
    endfunction

    function bit [MAX_STRB_W-1:0] random_strobes();
      bit [MAX_STRB_W-1:0] strobes;
      if ($urandom % 100 >= partial_strobe_pct) return '1;
      strobes = {$urandom, $urandom};
      if ($urandom % 8 == 0) strobes = '0;
      return strobes;
    endfunction

    function void add_error(hw_l2_axi_txn txn);
      int kinds[$];
      if ((error_mask & ERROR_LEN) != 0) kinds.push_back(ERROR_LEN);
      if ((error_mask & ERROR_SIZE) != 0) kinds.push_back(ERROR_SIZE);
      if ((error_mask & ERROR_FIXED) != 0) kinds.push_back(ERROR_FIXED);
      if ((error_mask & ERROR_PARTITION) != 0 && num_partitions < 64) kinds.push_back(ERROR_PARTITION);
      if (kinds.size() == 0) return;
      txn.error_kind = kinds[$urandom%kinds.size()];
      case (txn.error_kind)
        ERROR_LEN: txn.len = 8'($urandom_range(error_len_max, 1));
        ERROR_SIZE: begin
          txn.size = 3'($urandom % 7);
          if (txn.size == 3'd6) txn.size = 3'd7;
        end
        ERROR_FIXED: txn.burst = (reserved_burst && $urandom % 4 == 0) ? 2'b11 : 2'b00;
        default: txn.user[5:0] = 6'($urandom_range(63, num_partitions));
      endcase
    endfunction

    // New request, or null when the core stays idle this cycle
    function hw_l2_axi_txn next();
      hw_l2_axi_txn txn;
      int partition_index;
      if (directed.size() != 0) begin
        txn = directed.pop_front();
        txn.core = core;
        return txn;
      end
      if (!enabled || ($urandom % 100) >= rate_pct || partitions.size() == 0) return null;
      txn = new();
      partition_index = partitions[$urandom % partitions.size()];
      txn.core  = core;
      txn.write = ($urandom % 100) >= read_pct;
      txn.id    = 8'(id_base + ($urandom % id_count));
      txn.addr  = next_line_addr(partition_index) & ((64'd1 << addr_width) - 1);
      txn.len   = 0;
      txn.size  = 3'd6;
      txn.burst = ($urandom % 4 == 0) ? 2'b10 : 2'b01;
      txn.lock  = ($urandom % 100) < lock_pct;
      txn.user  = {2'($urandom % 4), 6'(partition_index)};
      if (($urandom % 100) < error_pct) add_error(txn);
      if (txn.write) begin
        for (int beat = 0; beat <= int'(txn.len); beat++) begin
          txn.wdata.push_back(random_data());
          txn.wstrb.push_back(random_strobes());
        end
      end
      return txn;
    endfunction
  endclass

endpackage
