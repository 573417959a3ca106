// Behavioral 1R1W register-file macro as the ASAP7 fake macros define it:
// one-cycle read, read data unknown after a cycle without a read and after a
// read of the word written in the same cycle
module tmx_macro_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
