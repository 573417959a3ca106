// Behavioral single-port SRAM macro as the ASAP7 fake macros define it:
// one-cycle read, and read data unknown (X, random bits under the
// simulator's --x-assign unique) after any cycle without a read
module tmx_macro_1rw #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
