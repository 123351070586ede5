// Two-port RAM wrapper with bit write mask

module zci_ram_1r1w
  import zci_pkg::*;
#(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128,
    localparam int RAM_ADDR_W = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_ren,
    input  logic [RAM_ADDR_W-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_wen,
    input  logic [RAM_ADDR_W-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic [     WIDTH-1:0] i_wmask
);

`ifndef SYNTHESIS

  // Behavioral model
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // A read of the address being written returns the old word, as the macro does.
  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem[i_waddr] <= (mem[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
    if (i_ren) begin
      rdata_r <= mem[i_raddr];
    end else begin
      rdata_r <= 'x;
    end
  end

  assign o_rdata = rdata_r;

`else

  // Tile from fakeregfile_128x64 or fakeregfile_64x64
  localparam int MACRO_DEPTH = DEPTH % 128 == 0 ? 128 : 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = DEPTH / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
  logic [COLS*MACRO_WIDTH-1:0] wmask_pad;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_row;
  logic [ROW_W-1:0] rd_sel;
  logic [ROW_W-1:0] wr_sel;
  logic [ROW_W-1:0] rd_row_r;

  if (DEPTH % MACRO_DEPTH != 0 || (ROWS & (ROWS - 1)) != 0) begin : g_bad_shape
    $fatal(1, "zci_ram_1r1w: no macro tiling for DEPTH %0d", DEPTH);
  end

  // Pad the unused macro bits
  if (COLS * MACRO_WIDTH > WIDTH) begin : g_pad
    assign wdata_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign wmask_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wmask};
  end else begin : g_no_pad
    assign wdata_pad = i_wdata;
    assign wmask_pad = i_wmask;
  end

  // Select the macro rows
  if (ROWS > 1) begin : g_rows
    assign rd_sel = i_raddr[RAM_ADDR_W-1-:ROW_W];
    assign wr_sel = i_waddr[RAM_ADDR_W-1-:ROW_W];
  end else begin : g_one_row
    assign rd_sel = '0;
    assign wr_sel = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      rd_row_r <= rd_sel;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (MACRO_DEPTH == 128) begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_ren && (rd_sel == ROW_W'(r))),
            .wen_in   (i_wen && (wr_sel == ROW_W'(r))),
            .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
            .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_ren && (rd_sel == ROW_W'(r))),
            .wen_in   (i_wen && (wr_sel == ROW_W'(r))),
            .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
            .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign o_rdata = rdata_row[rd_row_r][WIDTH-1:0];

`endif

endmodule
