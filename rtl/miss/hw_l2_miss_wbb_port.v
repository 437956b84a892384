// =============================================================================
// hw_l2_miss_wbb_port.v : write-back buffer data, strobes and read port
// =============================================================================
`include "hw_l2_defs.vh"

module hw_l2_miss_wbb_port #(
    parameter integer ENTRIES    = 16,
    parameter integer ENTRY_BITS = $clog2(ENTRIES)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Pushes
    input  wire                       push_valid,
    input  wire [  `HW_L2_PUSH_W-1:0] push_kind,
    input  wire [        ENTRIES-1:0] push_select,
    input  wire [     ENTRY_BITS-1:0] push_entry,
    input  wire [`HW_L2_S_DATA_W-1:0] push_data,
    input  wire [`HW_L2_S_STRB_W-1:0] push_strb,
    input  wire [`HW_L2_POISON_W-1:0] push_poison,
    input  wire [`HW_L2_S_STRB_W-1:0] line_strb,
    input  wire [`HW_L2_POISON_W-1:0] line_poison,
    input  wire [`HW_L2_S_DATA_W-1:0] line_data,
    // Forwarding, copies and memory write data
    input  wire                       forward_valid,
    input  wire [     ENTRY_BITS-1:0] forward_entry,
    output wire [`HW_L2_S_DATA_W-1:0] forward_data,
    output reg  [`HW_L2_POISON_W-1:0] forward_poison_reg,
    input  wire                       copy_req_valid,
    input  wire [     ENTRY_BITS-1:0] copy_req_entry,
    output wire                       copy_req_ready,
    output wire [`HW_L2_S_DATA_W-1:0] copy_data,
    output reg  [`HW_L2_POISON_W-1:0] copy_poison_reg,
    input  wire                       wdat_req_valid,
    input  wire [     ENTRY_BITS-1:0] wdat_req_entry,
    output wire                       wdat_req_ready,
    output reg                        wdat_valid_reg,
    output wire [`HW_L2_S_DATA_W-1:0] wdat_data,
    output reg  [`HW_L2_S_STRB_W-1:0] wdat_strb_reg
);

  localparam integer DATA_W = `HW_L2_S_DATA_W;
  localparam integer STRB_W = `HW_L2_S_STRB_W;
  localparam integer POISON_W = `HW_L2_POISON_W;

  integer                  i;

  reg     [    STRB_W-1:0] strb_reg            [0:ENTRIES-1];
  reg     [  POISON_W-1:0] poison_reg          [0:ENTRIES-1];

  // ===========================================================================
  // Push data, written one cycle after the push
  // ===========================================================================
  reg                      push_data_valid_reg;
  reg                      push_line_reg;
  reg     [ENTRY_BITS-1:0] push_entry_reg;
  reg     [    DATA_W-1:0] push_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_data_valid_reg <= 1'b0;
      push_line_reg       <= 1'b0;
      push_entry_reg      <= {ENTRY_BITS{1'b0}};
    end else begin
      push_data_valid_reg <= push_valid;
      push_line_reg       <= push_valid && (push_kind == `HW_L2_PUSH_LINE);
      push_entry_reg      <= push_entry;
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      push_data_reg <= push_data;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (push_select[i]) begin
        strb_reg[i] <= (push_kind == `HW_L2_PUSH_LINE) ? line_strb : push_strb;
        poison_reg[i] <= (push_kind == `HW_L2_PUSH_LINE) ? line_poison :
            (push_kind == `HW_L2_PUSH_AROUND) ? {POISON_W{1'b0}} : push_poison;
      end
    end
  end

  // ===========================================================================
  // Read port: forwarding, then copies, then memory write data
  // ===========================================================================
  wire                  read_forward;
  wire                  read_copy;
  wire                  read_wdat;
  wire                  ram_rd_en;
  wire [ENTRY_BITS-1:0] ram_rd_addr;

  assign read_forward = forward_valid;
  assign read_copy = copy_req_valid && !read_forward;
  assign read_wdat = wdat_req_valid && !read_forward && !read_copy;
  assign copy_req_ready = read_copy;
  assign wdat_req_ready = read_wdat;
  assign ram_rd_en = read_forward || read_copy || read_wdat;
  assign ram_rd_addr = read_forward ? forward_entry : read_copy ? copy_req_entry : wdat_req_entry;

  wire [DATA_W-1:0] ram_rd_data;

  hw_l2_miss_ram #(
      .WIDTH(DATA_W),
      .DEPTH(ENTRIES)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (push_data_valid_reg),
      .wr_addr(push_entry_reg),
      .wr_data(push_line_reg ? line_data : push_data_reg)
  );

  assign forward_data = ram_rd_data;
  assign copy_data    = ram_rd_data;
  assign wdat_data    = ram_rd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdat_valid_reg <= 1'b0;
    end else begin
      wdat_valid_reg <= read_wdat;
    end
  end

  always @(posedge clk) begin
    if (read_wdat) begin
      wdat_strb_reg <= strb_reg[wdat_req_entry];
    end
    if (read_forward) begin
      forward_poison_reg <= poison_reg[forward_entry];
    end
    if (read_copy) begin
      copy_poison_reg <= poison_reg[copy_req_entry];
    end
  end

endmodule
