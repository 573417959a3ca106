// First-word fall-through FIFO on a 1R1W RAM, with the ports of tmx_fifo.
// The head of the queue sits in a two-entry register stage, so m_data comes
// from flops and a push and a pop can both happen every cycle. A RAM read is
// issued whenever the stage will have room for its data one cycle later, and
// a push into an empty queue skips the RAM so that it shows on m_valid in the
// next cycle, as in tmx_fifo. The queue holds at most DEPTH entries in all.
module tmx_fifo_ram #(
    parameter integer WIDTH = 512,
    parameter integer DEPTH = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   sleep,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;

  // RAM pointers and the read in flight
  reg  [  PTR_W:0] wr_ptr_reg;
  reg  [  PTR_W:0] rd_ptr_reg;
  reg              pending_reg;

  // Output stage, head in slot 0
  reg  [WIDTH-1:0] slot0_reg;
  reg  [WIDTH-1:0] slot1_reg;
  reg  [      1:0] held_reg;

  wire [WIDTH-1:0] ram_rdata;

  wire [CNT_W-1:0] ram_count = wr_ptr_reg - rd_ptr_reg;
  wire             ram_empty = (ram_count == {CNT_W{1'b0}});

  assign count = ram_count + {{(CNT_W - 1) {1'b0}}, pending_reg} + {{(CNT_W - 2) {1'b0}}, held_reg};
  assign s_ready = (count != DEPTH[CNT_W-1:0]);
  assign m_valid = (held_reg != 2'd0);
  assign m_data = slot0_reg;

  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;
  wire [      1:0] left = held_reg - {1'b0, pop};

  // Where a push goes, and when the RAM is read
  wire             bypass = push && ram_empty && !pending_reg && (left != 2'd2);
  wire             ram_write = push && !bypass;
  wire             ram_read = !ram_empty && ((left + {1'b0, pending_reg}) < 2'd2);

  wire             arrive = pending_reg || bypass;
  wire [WIDTH-1:0] arrive_data = pending_reg ? ram_rdata : s_data;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg  <= {(PTR_W + 1) {1'b0}};
      rd_ptr_reg  <= {(PTR_W + 1) {1'b0}};
      pending_reg <= 1'b0;
      held_reg    <= 2'd0;
    end else begin
      if (ram_write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      pending_reg <= ram_read;
      held_reg    <= left + {1'b0, arrive};
    end
  end

  // Stage data, no reset
  always @(posedge clk) begin
    if (pop && (held_reg == 2'd2)) begin
      slot0_reg <= slot1_reg;
    end else if (arrive && (left == 2'd0)) begin
      slot0_reg <= arrive_data;
    end
    if (arrive && (left == 2'd1)) begin
      slot1_reg <= arrive_data;
    end
  end

  tmx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .sleep(sleep),
      .ren  (ram_read),
      .raddr(rd_ptr_reg[PTR_W-1:0]),
      .rdata(ram_rdata),
      .wen  (ram_write),
      .waddr(wr_ptr_reg[PTR_W-1:0]),
      .wdata(s_data)
  );

endmodule
