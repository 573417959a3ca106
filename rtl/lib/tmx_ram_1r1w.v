// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
// A read of the address written in the same cycle returns the old data, so
// callers bypass that case themselves. Synthesis maps the 128x64 shape to the
// ASAP7 fakeregfile_128x64 macro. Sleep blocks every access.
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
  generate
    if (WIDTH == 64 && DEPTH == 128) begin : g_macro
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wen_in   (write),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else begin : g_flops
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
