// Flop-based FIFO with valid/ready on both sides. DEPTH must be a power of
// two and at least 2.
module tmx_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam integer PTR_W = $clog2(DEPTH);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W:0] wr_ptr_reg;
  reg [PTR_W:0] rd_ptr_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign count   = wr_ptr_reg - rd_ptr_reg;
  assign s_ready = (count != DEPTH[PTR_W:0]);
  assign m_valid = (count != {(PTR_W + 1) {1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg[PTR_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {(PTR_W + 1) {1'b0}};
      rd_ptr_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg[PTR_W-1:0]] <= s_data;
    end
  end

endmodule
