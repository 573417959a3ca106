// Behavioral single-port RAM, read data held until the next read
module tmx_ram_model_1rw #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     access,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (access) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
