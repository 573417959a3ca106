// Single-port RAM wrapper with one-cycle read latency. Synthesis maps the
// 64x256 and 128x256 shapes to ASAP7 fakeram7_64x256 macros and the 128x128
// shape to two fakeram7_128x64 side by side, none of which has a write mask;
// simulation uses the behavioral model. Sleep blocks every access.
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
  generate
    if (WIDTH == 256 && DEPTH == 64) begin : g_macro64
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (access),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WIDTH == 256 && DEPTH == 128) begin : g_macro128
      wire [WIDTH-1:0] rdata_low;
      wire [WIDTH-1:0] rdata_high;
      reg high_reg;

      always @(posedge clk) begin
        if (access && !we) begin
          high_reg <= addr[$clog2(DEPTH)-1];
        end
      end

      fakeram7_64x256 u_low (
          .clk    (clk),
          .ce_in  (access && !addr[$clog2(DEPTH)-1]),
          .we_in  (we),
          .addr_in(addr[$clog2(DEPTH)-2:0]),
          .wd_in  (wdata),
          .rd_out (rdata_low)
      );

      fakeram7_64x256 u_high (
          .clk    (clk),
          .ce_in  (access && addr[$clog2(DEPTH)-1]),
          .we_in  (we),
          .addr_in(addr[$clog2(DEPTH)-2:0]),
          .wd_in  (wdata),
          .rd_out (rdata_high)
      );

      assign rdata = high_reg ? rdata_high : rdata_low;
    end else if (WIDTH == 128 && DEPTH == 128) begin : g_macro128x128
      localparam integer HALF_W = WIDTH / 2;

      fakeram7_128x64 u_low (
          .clk    (clk),
          .ce_in  (access),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[HALF_W-1:0]),
          .rd_out (rdata[HALF_W-1:0])
      );

      fakeram7_128x64 u_high (
          .clk    (clk),
          .ce_in  (access),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[WIDTH-1:HALF_W]),
          .rd_out (rdata[WIDTH-1:HALF_W])
      );
    end else begin : g_flops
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
