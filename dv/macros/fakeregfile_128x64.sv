// ASAP7 fakeregfile_128x64 simulation model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  // Testbenches flip stored bits through mem or flip_bit
  logic [63:0] mem[128]  /* verilator public_flat_rw */;

  // Flip one stored bit
  task automatic flip_bit(input logic [6:0] addr, input logic [5:0] index);
    mem[addr][index] = ~mem[addr][index];
  endtask

  // Write masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read with one cycle of latency
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
