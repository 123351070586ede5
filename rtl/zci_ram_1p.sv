// One-port RAM wrapper

module zci_ram_1p
  import zci_pkg::*;
#(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 39,
    localparam int RAM_ADDR_W = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_ce,
    input  logic                  i_we,
    input  logic [RAM_ADDR_W-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

`ifndef SYNTHESIS

  // Behavioral model
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Read data is only defined in the cycle after a read, as in the macro.
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem[i_addr] <= i_wdata;
    end
    if (i_ce && !i_we) begin
      rdata_r <= mem[i_addr];
    end else begin
      rdata_r <= 'x;
    end
  end

  assign o_rdata = rdata_r;

`else

  // Tile from fakeram7_2048x39
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int ROWS = DEPTH / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_row;
  logic [ROW_W-1:0] row_sel;
  logic [ROW_W-1:0] rd_row_r;

  if (DEPTH % MACRO_DEPTH != 0 || (ROWS & (ROWS - 1)) != 0) begin : g_bad_shape
    $fatal(1, "zci_ram_1p: no macro tiling for DEPTH %0d", DEPTH);
  end

  // Pad the unused macro bits
  if (COLS * MACRO_WIDTH > WIDTH) begin : g_pad
    assign wdata_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
  end else begin : g_no_pad
    assign wdata_pad = i_wdata;
  end

  // Select the macro row
  if (ROWS > 1) begin : g_rows
    assign row_sel = i_addr[RAM_ADDR_W-1-:ROW_W];
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      rd_row_r <= row_sel;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce && (row_sel == ROW_W'(r))),
          .we_in  (i_we),
          .addr_in(i_addr[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  assign o_rdata = rdata_row[rd_row_r][WIDTH-1:0];

`endif

endmodule
