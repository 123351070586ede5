// ASAP7 fakeram7_2048x39 simulation model

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  // Testbenches flip stored bits through mem or flip_bit
  logic [38:0] mem[2048]  /* verilator public_flat_rw */;

  // Flip one stored bit
  task automatic flip_bit(input logic [10:0] addr, input logic [5:0] index);
    mem[addr][index] = ~mem[addr][index];
  endtask

  // Return the old word on a write and X when the macro is idle
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
