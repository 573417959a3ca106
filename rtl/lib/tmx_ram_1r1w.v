// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
// A read of the address written in the same cycle returns the old data, so
// callers bypass that case themselves. Stands in for the fakeregfile macros.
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

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (wen && !sleep) begin
      mem_reg[waddr] <= wdata;
    end
    if (ren && !sleep) begin
      rdata_reg <= mem_reg[raddr];
    end
  end

  assign rdata = rdata_reg;

endmodule
