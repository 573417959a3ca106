// Single-port RAM wrapper with one-cycle read latency. Read data is valid in
// the cycle after a read only. Under TMX_MACROS an array of more than 4,096
// bits is tiled over ASAP7 SRAM macros, none of which has a write mask:
// fakeram7_64x256 for words of 256 bits or more (one macro row per 64
// words) and fakeram7_128x64 for narrower words (one row per 128 words).
// Smaller arrays stay flops. Sleep blocks every access.
module tmx_ram_1rw #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     sleep,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  wire access = en && !sleep;

`ifdef TMX_MACROS
  localparam integer AW = $clog2(DEPTH);
  localparam integer BITS = DEPTH * WIDTH;
  localparam integer MACRO_W = (WIDTH >= 256) ? 256 : 64;
  localparam integer MACRO_D = (WIDTH >= 256) ? 64 : 128;
  localparam integer MACRO_AW = $clog2(MACRO_D);
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (BITS <= 4096) begin : g_flops
      tmx_ram_model_1rw #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_model (
          .clk   (clk),
          .access(access),
          .we    (we),
          .addr  (addr),
          .wdata (wdata),
          .rdata (rdata)
      );
    end else begin : g_macros
      wire [COLS*MACRO_W-1:0] wide_wdata;
      wire [COLS*MACRO_W-1:0] row_rdata    [0:ROWS-1];
      wire [    MACRO_AW-1:0] macro_addr;
      wire [       ROW_W-1:0] row_sel;
      reg  [       ROW_W-1:0] read_row_reg;

      if (COLS * MACRO_W > WIDTH) begin : g_pad
        assign wide_wdata = {{(COLS * MACRO_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact
        assign wide_wdata = wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign macro_addr = addr[MACRO_AW-1:0];
        assign row_sel    = addr[AW-1:MACRO_AW];
      end else if (AW < MACRO_AW) begin : g_short
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
        assign row_sel    = 1'b0;
      end else begin : g_full
        assign macro_addr = addr;
        assign row_sel    = 1'b0;
      end

      always @(posedge clk) begin
        if (access && !we) begin
          read_row_reg <= row_sel;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row_macros
        for (col = 0; col < COLS; col = col + 1) begin : g_col_macros
          if (MACRO_W == 256) begin : g_ram256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (access && (row_sel == row)),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
            );
          end else begin : g_ram64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (access && (row_sel == row)),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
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
  tmx_ram_model_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk   (clk),
      .access(access),
      .we    (we),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
  );
`endif

endmodule
