// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
// Read data is valid in the cycle after a read only, and a read of the
// address written in the same cycle returns undefined data, so callers
// bypass that case themselves. Under TMX_MACROS an array of more than 4,096
// bits is tiled over ASAP7 register-file macros (fakeregfile_64x64 up to 64
// words, fakeregfile_128x64 otherwise, with several rows of macros past 128
// words), and smaller arrays stay flops. Sleep blocks every access.
module tmx_ram_1r1w #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     sleep,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  wire read = ren && !sleep;
  wire write = wen && !sleep;

`ifdef TMX_MACROS
  localparam integer AW = $clog2(DEPTH);
  localparam integer BITS = DEPTH * WIDTH;
  localparam integer MACRO_W = 64;
  localparam integer MACRO_D = (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_AW = $clog2(MACRO_D);
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (BITS <= 4096) begin : g_flops
      tmx_ram_model_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_model (
          .clk  (clk),
          .read (read),
          .raddr(raddr),
          .rdata(rdata),
          .write(write),
          .waddr(waddr),
          .wdata(wdata)
      );
    end else begin : g_macros
      wire [COLS*MACRO_W-1:0] wide_wdata;
      wire [COLS*MACRO_W-1:0] row_rdata    [0:ROWS-1];
      wire [    MACRO_AW-1:0] macro_raddr;
      wire [    MACRO_AW-1:0] macro_waddr;
      wire [       ROW_W-1:0] read_row;
      wire [       ROW_W-1:0] write_row;
      reg  [       ROW_W-1:0] read_row_reg;

      if (COLS * MACRO_W > WIDTH) begin : g_pad
        assign wide_wdata = {{(COLS * MACRO_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact
        assign wide_wdata = wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign macro_raddr = raddr[MACRO_AW-1:0];
        assign macro_waddr = waddr[MACRO_AW-1:0];
        assign read_row    = raddr[AW-1:MACRO_AW];
        assign write_row   = waddr[AW-1:MACRO_AW];
      end else if (AW < MACRO_AW) begin : g_short
        assign macro_raddr = {{(MACRO_AW - AW) {1'b0}}, raddr};
        assign macro_waddr = {{(MACRO_AW - AW) {1'b0}}, waddr};
        assign read_row    = 1'b0;
        assign write_row   = 1'b0;
      end else begin : g_full
        assign macro_raddr = raddr;
        assign macro_waddr = waddr;
        assign read_row    = 1'b0;
        assign write_row   = 1'b0;
      end

      always @(posedge clk) begin
        if (read) begin
          read_row_reg <= read_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row_macros
        for (col = 0; col < COLS; col = col + 1) begin : g_col_macros
          if (MACRO_D == 64) begin : g_rf64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read && (read_row == row)),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (write && (write_row == row)),
                .waddr_in (macro_waddr),
                .wdata_in (wide_wdata[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end else begin : g_rf128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read && (read_row == row)),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (write && (write_row == row)),
                .waddr_in (macro_waddr),
                .wdata_in (wide_wdata[col*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}})
            );
          end
        end
      end

      wire [COLS*MACRO_W-1:0] wide_rdata = row_rdata[read_row_reg];
      assign rdata = wide_rdata[WIDTH-1:0];

      // Padding bits of the last macro column
      wire unused_rdata = ^wide_rdata;
    end
  endgenerate
`else
  tmx_ram_model_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk  (clk),
      .read (read),
      .raddr(raddr),
      .rdata(rdata),
      .write(write),
      .waddr(waddr),
      .wdata(wdata)
  );
`endif

endmodule
