// Behavioral two-port RAM, read data held until the next read
module tmx_ram_model_1r1w #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     read,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     write,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (write) begin
      mem_reg[waddr] <= wdata;
    end
    if (read) begin
      rdata_reg <= mem_reg[raddr];
    end
  end

  assign rdata = rdata_reg;

endmodule
