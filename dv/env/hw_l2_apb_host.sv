// =============================================================================
// hw_l2_apb_host.sv : APB3 host with read and write tasks
// =============================================================================

module hw_l2_apb_host #(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [DATA_W-1:0] pwdata,
    input  logic [DATA_W-1:0] prdata,
    input  logic              pready,
    input  logic              pslverr
);

  int unsigned idle_max = 2;
  int unsigned wait_limit = 64;
  int unsigned transfers;
  int unsigned unexpected_errors;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  end

  // Requests are driven with blocking assignments on the falling edge and
  // PREADY, PRDATA and PSLVERR are sampled on the rising edge. Driving on the
  // rising edge with nonblocking assignments from a task is reordered by one of
  // the simulators, so every transfer ends with an idle cycle instead.
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] address,
                          input logic [DATA_W-1:0] write_data, output logic [DATA_W-1:0] read_data,
                          output bit error);
    int unsigned waits;
    int unsigned idle;
    idle = (idle_max == 0) ? 0 : $urandom_range(idle_max, 0);
    repeat (idle) @(negedge clk);
    @(negedge clk);
    while (!rst_n) @(negedge clk);

    // setup
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? write_data : $urandom;
    @(negedge clk);

    // access
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1 || !rst_n) break;
      waits++;
      if (waits > wait_limit) $fatal(1, "%m: no PREADY after %0d cycles at 0x%h", waits, address);
    end
    read_data = prdata;
    error     = (pslverr === 1'b1);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] data,
                       input bit expect_error = 1'b0);
    logic [DATA_W-1:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error);
    if (error != expect_error) begin
      unexpected_errors++;
      $error("%m: write 0x%h to 0x%h PSLVERR %0d, expected %0d", data, address, error,
             expect_error);
    end
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    bit error;
    transfer(1'b0, address, '0, data, error);
    if (error != expect_error) begin
      unexpected_errors++;
      $error("%m: read of 0x%h PSLVERR %0d, expected %0d", address, error, expect_error);
    end
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] expected,
                            input logic [DATA_W-1:0] mask = '1, input bit expect_error = 1'b0);
    logic [DATA_W-1:0] data;
    read(address, data, expect_error);
    if (((data ^ expected) & mask) != '0) begin
      unexpected_errors++;
      $error("%m: read of 0x%h gave 0x%h, expected 0x%h under mask 0x%h", address, data, expected,
             mask);
    end
  endtask

endmodule
