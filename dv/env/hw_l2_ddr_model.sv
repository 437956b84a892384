// =============================================================================
// hw_l2_ddr_model.sv : DDR controller model, AXI4 slave over sparse memory
// =============================================================================

// =============================================================================
// Shared memory content
// =============================================================================
package hw_l2_ddr_pkg;

  localparam int LINE_BITS = 512;
  localparam int LINE_BYTES = 64;

  // Address channel order of a memory with a line rate
  localparam int unsigned ADDRESS_BOTH = 0;
  localparam int unsigned ADDRESS_AR_FIRST = 1;
  localparam int unsigned ADDRESS_DRAWN = 2;

  // Content of a line never written, a pure function of its line address
  function automatic logic [LINE_BITS-1:0] default_line(input logic [63:0] line);
    logic [LINE_BITS-1:0] data;
    logic [63:0] mix;
    for (int word = 0; word < 8; word++) begin
      mix = line * 64'h9e3779b97f4a7c15 + 64'(word + 1) * 64'hd1b54a32d192ed03;
      mix = mix ^ (mix >> 29);
      mix = mix * 64'hbf58476d1ce4e5b9;
      mix = mix ^ (mix >> 32);
      data[word*64+:64] = mix;
    end
    return data;
  endfunction

  // Byte-strobed merge of a line
  function automatic logic [LINE_BITS-1:0] merge_line(input logic [LINE_BITS-1:0] old_data,
                                                      input logic [LINE_BITS-1:0] new_data,
                                                      input logic [LINE_BYTES-1:0] strobes);
    logic [LINE_BITS-1:0] data;
    data = old_data;
    for (int i = 0; i < LINE_BYTES; i++) if (strobes[i]) data[i*8+:8] = new_data[i*8+:8];
    return data;
  endfunction

endpackage

// =============================================================================
// Model
// =============================================================================
module hw_l2_ddr_model #(
    parameter int ADDR_WIDTH = 40,
    parameter int ID_WIDTH   = 6,
    parameter int DATA_WIDTH = 256,
    parameter int MAX_RANGES = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // AW
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [    ID_WIDTH-1:0] s_axi_awid,
    input  logic [  ADDR_WIDTH-1:0] s_axi_awaddr,
    input  logic [             7:0] s_axi_awlen,
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    // W
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  DATA_WIDTH-1:0] s_axi_wdata,
    input  logic [DATA_WIDTH/8-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    // B
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [    ID_WIDTH-1:0] s_axi_bid,
    output logic [             1:0] s_axi_bresp,
    // AR
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [    ID_WIDTH-1:0] s_axi_arid,
    input  logic [  ADDR_WIDTH-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    // R
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [    ID_WIDTH-1:0] s_axi_rid,
    output logic [  DATA_WIDTH-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast
);

  import hw_l2_ddr_pkg::*;

  localparam int BEAT_BYTES = DATA_WIDTH / 8;
  localparam int BEATS_PER_LINE = LINE_BYTES / BEAT_BYTES;
  localparam int BEAT_SIZE = $clog2(BEAT_BYTES);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ===========================================================================
  // Settings (written by the testbench, usually before reset ends)
  // ===========================================================================
  // Read latency from the AR handshake cycle to the first R beat, drawn in
  // [read_latency_min, read_latency_max] plus up to read_jitter cycles
  int unsigned        read_latency_min = 4;
  int unsigned        read_latency_max = 40;
  int unsigned        read_jitter = 0;
  // B latency from the last W beat of a write
  int unsigned        write_latency_min = 2;
  int unsigned        write_latency_max = 30;
  // Ready probabilities in percent
  int unsigned        arready_percent = 100;
  int unsigned        awready_percent = 100;
  int unsigned        wready_percent = 100;
  // Memory accepts one line on AR or AW every line_interval cycles (0 for no
  // limit). Credit builds up by one per cycle to a cap of line_credit_lines
  // lines, so the rate never exceeds the setting and idle time beyond that
  // cap is not saved up.
  int unsigned        line_interval = 0;
  int unsigned        line_credit_lines = 1;
  // With both address channels valid: take both (ADDRESS_BOTH), AR alone
  // (ADDRESS_AR_FIRST) or one of them drawn at random (ADDRESS_DRAWN)
  int unsigned        address_order = ADDRESS_BOTH;
  // Percent of cycles in which a ready R or B is held back
  int unsigned        rgap_percent = 0;
  int unsigned        bgap_percent = 0;
  // Pick among ready reads at random instead of oldest first
  bit                 read_reorder = 1;
  // Interleave beats of different IDs on R
  bit                 read_interleave = 0;
  // Random errors in percent, code SLVERR or DECERR at random
  int unsigned        read_error_percent = 0;
  int unsigned        write_error_percent = 0;
  // A read error marks one random beat only instead of every beat
  bit                 read_error_one_beat = 0;
  // Error ranges of line addresses, inclusive
  int unsigned        range_count = 0;
  logic        [63:0] range_low                    [MAX_RANGES];
  logic        [63:0] range_high                   [MAX_RANGES];
  logic        [ 1:0] range_resp                   [MAX_RANGES];
  bit                 range_on_read                [MAX_RANGES];
  bit                 range_on_write               [MAX_RANGES];

  // ===========================================================================
  // State
  // ===========================================================================
  typedef struct {
    logic [ID_WIDTH-1:0]   id;
    logic [ADDR_WIDTH-1:0] addr;
    int unsigned           beats;
    int unsigned           sent;
    longint unsigned       ready_cycle;
    longint unsigned       sequence_number;
    logic [1:0]            resp[256];
  } read_t;

  typedef struct {
    logic [ID_WIDTH-1:0]   id;
    logic [ADDR_WIDTH-1:0] addr;
    int unsigned           beats;
    int unsigned           received;
    logic [1:0]            resp;
  } write_t;

  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [BEAT_BYTES-1:0] strobes;
    logic                  last;
  } wbeat_t;

  typedef struct {
    logic [ID_WIDTH-1:0] id;
    logic [1:0]          resp;
    longint unsigned     ready_cycle;
    longint unsigned     sequence_number;
  } bresp_t;

  logic            [LINE_BITS-1:0] memory            [logic [63:0]];

  read_t                           reads             [$];
  write_t                          writes            [$];
  wbeat_t                          wbeats            [$];
  bresp_t                          bresps            [$];
  longint unsigned                 cycle;
  longint unsigned                 sequence_counter;
  int                              current_read;
  int                              line_credit;
  logic                            arready_reg;
  logic                            awready_reg;
  logic                            aw_drawn_reg;
  int unsigned                     address_order_reg;

  // Port activity
  longint unsigned                 busy_cycles;
  longint unsigned                 window_cycles;
  bit                              window_open;

  // Totals
  longint unsigned                 read_count;
  longint unsigned                 write_count;
  longint unsigned                 read_error_count;
  longint unsigned                 write_error_count;

  // ===========================================================================
  // Back door
  // ===========================================================================
  function automatic logic [LINE_BITS-1:0] backdoor_read(input logic [63:0] line);
    if (memory.exists(line)) return memory[line];
    return default_line(line);
  endfunction

  function automatic void backdoor_write(input logic [63:0] line, input logic [LINE_BITS-1:0] data);
    memory[line] = data;
  endfunction

  function automatic bit backdoor_written(input logic [63:0] line);
    return memory.exists(line);
  endfunction

  function automatic void add_error_range(input logic [63:0] low, input logic [63:0] high,
                                          input logic [1:0] resp, input bit on_read,
                                          input bit on_write);
    if (range_count >= MAX_RANGES) begin
      $error("ddr model: more than %0d error ranges", MAX_RANGES);
      return;
    end
    range_low[range_count] = low;
    range_high[range_count] = high;
    range_resp[range_count] = resp;
    range_on_read[range_count] = on_read;
    range_on_write[range_count] = on_write;
    range_count++;
  endfunction

  function automatic void set_read_latency(input int unsigned low, input int unsigned high,
                                           input int unsigned jitter);
    read_latency_min = low;
    read_latency_max = high;
    read_jitter = jitter;
  endfunction

  function automatic void set_write_latency(input int unsigned low, input int unsigned high);
    write_latency_min = low;
    write_latency_max = high;
  endfunction

  function automatic void set_ready_percent(input int unsigned ar, input int unsigned aw,
                                            input int unsigned w);
    arready_percent = ar;
    awready_percent = aw;
    wready_percent  = w;
  endfunction

  function automatic void set_line_interval(input int unsigned interval);
    line_interval = interval;
    line_credit   = int'(interval);
  endfunction

  function automatic bit line_open();
    return line_interval == 0 || line_credit >= int'(line_interval);
  endfunction

  function automatic int line_credit_cap();
    return int'(line_interval * (line_credit_lines > 1 ? line_credit_lines : 1));
  endfunction

  // Busy window: cycles with an R or W beat handshake
  function automatic void window_start();
    busy_cycles   = 0;
    window_cycles = 0;
    window_open   = 1;
  endfunction

  function automatic void window_stop();
    window_open = 0;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [1:0] random_error();
    return ($urandom % 2 == 1) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  function automatic logic [1:0] range_code(input logic [63:0] line, input bit is_read);
    for (int i = 0; i < int'(range_count); i++) begin
      if (line >= range_low[i] && line <= range_high[i] &&
          (is_read ? range_on_read[i] : range_on_write[i]))
        return range_resp[i];
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [63:0] line_of(input logic [ADDR_WIDTH-1:0] addr);
    return 64'(addr >> 6);
  endfunction

  function automatic int unsigned beat_half(input logic [ADDR_WIDTH-1:0] addr);
    return int'(addr[5:0]) / BEAT_BYTES;
  endfunction

  function automatic int unsigned draw(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // Address of beat k of an INCR burst of full beats
  function automatic logic [ADDR_WIDTH-1:0] beat_addr(input logic [ADDR_WIDTH-1:0] addr,
                                                      input int unsigned beat);
    logic [ADDR_WIDTH-1:0] aligned;
    aligned = addr & ~ADDR_WIDTH'(BEAT_BYTES - 1);
    return aligned + ADDR_WIDTH'(beat * BEAT_BYTES);
  endfunction

  function automatic void write_beat(input logic [ADDR_WIDTH-1:0] addr,
                                     input logic [DATA_WIDTH-1:0] data,
                                     input logic [BEAT_BYTES-1:0] strobes);
    logic [63:0] line;
    logic [LINE_BITS-1:0] row;
    logic [LINE_BITS-1:0] wide_data;
    logic [LINE_BYTES-1:0] wide_strobes;
    int unsigned half;
    line = line_of(addr);
    half = beat_half(addr);
    row = backdoor_read(line);
    wide_data = '0;
    wide_strobes = '0;
    wide_data[half*DATA_WIDTH+:DATA_WIDTH] = data;
    wide_strobes[half*BEAT_BYTES+:BEAT_BYTES] = strobes;
    memory[line] = merge_line(row, wide_data, wide_strobes);
  endfunction

  // Oldest outstanding read of an ID is the only one that may send
  function automatic bit read_eligible(input int index, input longint unsigned when);
    if (reads[index].ready_cycle > when) return 0;
    for (int i = 0; i < index; i++) if (reads[i].id == reads[index].id) return 0;
    return 1;
  endfunction

  function automatic bit bresp_eligible(input int index, input longint unsigned when);
    if (bresps[index].ready_cycle > when) return 0;
    for (int i = 0; i < index; i++) if (bresps[i].id == bresps[index].id) return 0;
    return 1;
  endfunction

  // Pair buffered W beats with writes in AW order and apply them
  function automatic void drain_wbeats();
    int target;
    while (wbeats.size() > 0) begin
      target = -1;
      foreach (writes[i]) begin
        if (writes[i].received < writes[i].beats) begin
          target = i;
          break;
        end
      end
      if (target < 0) break;
      if (wbeats[0].last != (writes[target].received + 1 == writes[target].beats))
        $error(
            "ddr model: WLAST %0b on beat %0d of a %0d-beat write (id %0h)",
            wbeats[0].last,
            writes[target].received,
            writes[target].beats,
            writes[target].id
        );
      if (writes[target].resp == RESP_OKAY)
        write_beat(beat_addr(writes[target].addr, writes[target].received), wbeats[0].data,
                   wbeats[0].strobes);
      writes[target].received++;
      void'(wbeats.pop_front());
      if (writes[target].received == writes[target].beats) begin
        bresp_t b;
        b.id = writes[target].id;
        b.resp = writes[target].resp;
        b.ready_cycle = cycle + 64'(draw(write_latency_min, write_latency_max));
        b.sequence_number = sequence_counter++;
        bresps.push_back(b);
        writes.delete(target);
      end
    end
  endfunction

  function automatic void accept_read();
    read_t rd;
    logic [1:0] code;
    rd.id = s_axi_arid;
    rd.addr = s_axi_araddr;
    rd.beats = int'(s_axi_arlen) + 1;
    rd.sent = 0;
    rd.ready_cycle = cycle + 64'(draw(read_latency_min, read_latency_max)) +
        64'(draw(0, read_jitter));
    rd.sequence_number = sequence_counter++;
    if (s_axi_arburst != 2'b01 || s_axi_arsize != 3'(BEAT_SIZE))
      $error("ddr model: AR burst %0d size %0d not supported", s_axi_arburst, s_axi_arsize);
    code = range_code(line_of(s_axi_araddr), 1);
    if (code == RESP_OKAY && chance(read_error_percent)) code = random_error();
    for (int i = 0; i < 256; i++) rd.resp[i] = RESP_OKAY;
    if (code != RESP_OKAY) begin
      read_error_count++;
      if (read_error_one_beat) rd.resp[$urandom%rd.beats] = code;
      else for (int i = 0; i < rd.beats; i++) rd.resp[i] = code;
    end
    reads.push_back(rd);
    read_count++;
  endfunction

  function automatic void accept_write();
    write_t wr;
    logic [1:0] code;
    wr.id = s_axi_awid;
    wr.addr = s_axi_awaddr;
    wr.beats = int'(s_axi_awlen) + 1;
    wr.received = 0;
    if (s_axi_awburst != 2'b01 || s_axi_awsize != 3'(BEAT_SIZE))
      $error("ddr model: AW burst %0d size %0d not supported", s_axi_awburst, s_axi_awsize);
    code = range_code(line_of(s_axi_awaddr), 0);
    if (code == RESP_OKAY && chance(write_error_percent)) code = random_error();
    if (code != RESP_OKAY) write_error_count++;
    wr.resp = code;
    writes.push_back(wr);
    write_count++;
  endfunction

  // Next R beat for the cycle after this edge
  task automatic select_read(input longint unsigned when);
    int picked;
    int count;
    picked = -1;
    if (!read_interleave && current_read >= 0) begin
      picked = current_read;
    end else begin
      count = 0;
      foreach (reads[i]) begin
        if (read_eligible(i, when)) begin
          count++;
          if (picked < 0) picked = i;
          else if (read_reorder && ($urandom % count) == 0) picked = i;
        end
      end
    end
    if (picked < 0 || chance(rgap_percent)) begin
      s_axi_rvalid <= 1'b0;
      return;
    end
    current_read = picked;
    s_axi_rvalid <= 1'b1;
    s_axi_rid <= reads[picked].id;
    s_axi_rresp <= reads[picked].resp[reads[picked].sent];
    s_axi_rlast <= (reads[picked].sent + 1 == reads[picked].beats);
    begin
      logic [ADDR_WIDTH-1:0] addr;
      logic [ LINE_BITS-1:0] row;
      addr = beat_addr(reads[picked].addr, reads[picked].sent);
      row  = backdoor_read(line_of(addr));
      s_axi_rdata <= row[beat_half(addr)*DATA_WIDTH+:DATA_WIDTH];
    end
  endtask

  task automatic select_bresp(input longint unsigned when);
    int picked;
    int count;
    picked = -1;
    count  = 0;
    foreach (bresps[i]) begin
      if (bresp_eligible(i, when)) begin
        count++;
        if (picked < 0) picked = i;
        else if (($urandom % count) == 0) picked = i;
      end
    end
    if (picked < 0 || chance(bgap_percent)) begin
      s_axi_bvalid <= 1'b0;
      return;
    end
    s_axi_bvalid <= 1'b1;
    s_axi_bid <= bresps[picked].id;
    s_axi_bresp <= bresps[picked].resp;
    bresps.delete(picked);
  endtask

  // ===========================================================================
  // Channels
  // ===========================================================================
  // Address readies follow the other channel's valid in the same cycle, so
  // that an ordered memory takes one line per cycle with no credit debt. The
  // order setting is registered, because a test that changes it at a clock
  // edge would otherwise change a ready while that edge samples it.
  assign s_axi_arready = arready_reg &&
      !(address_order_reg == ADDRESS_DRAWN && s_axi_awvalid && aw_drawn_reg);
  assign s_axi_awready = awready_reg &&
      !(address_order_reg == ADDRESS_AR_FIRST && s_axi_arvalid) &&
      !(address_order_reg == ADDRESS_DRAWN && s_axi_arvalid && !aw_drawn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      current_read = -1;
      arready_reg <= 1'b0;
      awready_reg <= 1'b0;
      aw_drawn_reg <= 1'b0;
      address_order_reg <= ADDRESS_BOTH;
      s_axi_wready <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
    end else begin
      // Busy count of this cycle
      if (window_open) begin
        window_cycles++;
        if ((s_axi_rvalid && s_axi_rready) || (s_axi_wvalid && s_axi_wready)) busy_cycles++;
      end

      // Requests
      if (s_axi_arvalid && s_axi_arready) accept_read();
      if (s_axi_awvalid && s_axi_awready) accept_write();
      if (s_axi_wvalid && s_axi_wready) begin
        wbeat_t beat;
        beat.data = s_axi_wdata;
        beat.strobes = s_axi_wstrb;
        beat.last = s_axi_wlast;
        wbeats.push_back(beat);
      end
      drain_wbeats();

      // R beat done
      if (s_axi_rvalid && s_axi_rready) begin
        reads[current_read].sent++;
        if (reads[current_read].sent == reads[current_read].beats) begin
          reads.delete(current_read);
          current_read = -1;
        end else if (read_interleave) begin
          current_read = -1;
        end
      end

      // Next R and B
      if (!s_axi_rvalid || s_axi_rready) select_read(cycle + 1);
      if (!s_axi_bvalid || s_axi_bready) select_bresp(cycle + 1);

      // Line acceptance rate. A cycle with AR and AW both taken leaves the
      // credit one line in debt, which the next lines wait out.
      if (line_interval != 0) begin
        if (s_axi_arvalid && s_axi_arready) line_credit -= int'(line_interval);
        if (s_axi_awvalid && s_axi_awready) line_credit -= int'(line_interval);
        if (line_credit < line_credit_cap()) line_credit++;
      end

      // Random readies, W held off while too many beats wait for their AW
      arready_reg <= chance(arready_percent) && line_open();
      awready_reg <= chance(awready_percent) && line_open();
      s_axi_wready <= chance(wready_percent) && wbeats.size() < 16;
      address_order_reg <= address_order;
      if (address_order == ADDRESS_DRAWN) aw_drawn_reg <= $urandom % 2 == 1;
    end
    cycle++;
  end

  initial begin
    cycle = 0;
    sequence_counter = 0;
    current_read = -1;
    line_credit = 0;
    busy_cycles = 0;
    window_cycles = 0;
    window_open = 0;
    read_count = 0;
    write_count = 0;
    read_error_count = 0;
    write_error_count = 0;
  end

endmodule
