// Single-port RAM wrapper with one-cycle read latency. The behavioral model
// below stands in for the ASAP7 fakeram macros, which have no write mask.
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

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en && !sleep) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
