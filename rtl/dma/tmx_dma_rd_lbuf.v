// Line queue that takes and gives up to two entries per cycle
module tmx_dma_rd_lbuf #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 8,
    parameter integer PUSHES = 2,
    parameter integer POPS   = 2
) (
    clk,
    rst_n,
    flush,
    s_push,
    s_data,
    s_room,
    m_valid,
    m_data,
    m_pop
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [1:0] s_push;
  input wire [2*WIDTH-1:0] s_data;
  output wire s_room;
  output wire [1:0] m_valid;
  output wire [2*WIDTH-1:0] m_data;
  input wire [1:0] m_pop;

  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer ROOM_LIMIT = DEPTH - PUSHES;
  localparam [IDX_W:0] ROOM_MAX = ROOM_LIMIT[IDX_W:0];
  localparam [IDX_W:0] TWO = 2;

  reg  [WIDTH-1:0] mem_reg                                            [0:DEPTH-1];
  reg  [  IDX_W:0] wr_ptr_reg;
  reg  [  IDX_W:0] rd_ptr_reg;

  wire [  IDX_W:0] count = wr_ptr_reg - rd_ptr_reg;
  wire [      1:0] push_count = {1'b0, s_push[0]} + {1'b0, s_push[1]};
  wire [      1:0] pop_count = {1'b0, m_pop[0]} + {1'b0, m_pop[1]};
  wire [IDX_W-1:0] wr_next = wr_ptr_reg[IDX_W-1:0] + 1'b1;

  // Room is judged on the registered count, so a pop never frees space in
  // its own cycle. PUSHES lines a cycle flow through 2 * PUSHES entries, and
  // every further PUSHES entries ride out one more cycle of a held reader.
  assign s_room = (count <= ROOM_MAX);

  // A reader of one line a cycle gets no second read port
  generate
    if (POPS > 1) begin : g_two
      wire [IDX_W-1:0] rd_next = rd_ptr_reg[IDX_W-1:0] + 1'b1;
      assign m_valid = {count >= TWO, count != {(IDX_W + 1) {1'b0}}};
      assign m_data  = {mem_reg[rd_next], mem_reg[rd_ptr_reg[IDX_W-1:0]]};
    end else begin : g_one
      assign m_valid = {1'b0, count != {(IDX_W + 1) {1'b0}}};
      assign m_data  = {{WIDTH{1'b0}}, mem_reg[rd_ptr_reg[IDX_W-1:0]]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {(IDX_W + 1) {1'b0}};
      rd_ptr_reg <= {(IDX_W + 1) {1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(IDX_W - 1) {1'b0}}, push_count};
      rd_ptr_reg <= rd_ptr_reg + {{(IDX_W - 1) {1'b0}}, pop_count};
    end
  end

  always @(posedge clk) begin
    if (s_push[0]) begin
      mem_reg[wr_ptr_reg[IDX_W-1:0]] <= s_data[WIDTH-1:0];
    end
    if (s_push[1]) begin
      mem_reg[wr_next] <= s_data[2*WIDTH-1:WIDTH];
    end
  end

endmodule
