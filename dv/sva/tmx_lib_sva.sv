// Assertions bound to the RAM wrappers and the RAM-backed FIFO

// The wrappers have no reset, so the checks start two cycles into the run,
// after every testbench has driven its reset for at least one edge.
module tmx_ram_1rw_sva (
    input wire clk,
    input wire sleep,
    input wire en
);

  int cycles = 0;

  always @(posedge clk) begin
    if (cycles < 2) cycles <= cycles + 1;
  end

  a_no_access_asleep :
  assert property (@(posedge clk) disable iff (cycles < 2) !(en && sleep));

endmodule

module tmx_ram_1r1w_sva (
    input wire clk,
    input wire sleep,
    input wire ren,
    input wire wen
);

  int cycles = 0;

  always @(posedge clk) begin
    if (cycles < 2) cycles <= cycles + 1;
  end

  a_no_read_asleep :
  assert property (@(posedge clk) disable iff (cycles < 2) !(ren && sleep));

  a_no_write_asleep :
  assert property (@(posedge clk) disable iff (cycles < 2) !(wen && sleep));

endmodule

module tmx_fifo_ram_sva #(
    parameter integer DEPTH = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   s_valid,
    input wire                   s_ready,
    input wire                   m_valid,
    input wire                   m_ready,
    input wire                   ram_read,
    input wire                   ram_write,
    input wire                   ram_empty,
    input wire [            1:0] held_reg,
    input wire                   pending_reg,
    input wire [$clog2(DEPTH):0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg <= 2'd2);

  // Read data always finds room in the output stage
  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pending_reg |-> (held_reg - {1'b0, m_valid && m_ready}) < 2'd2);

  a_read_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> !ram_empty);

  // Order is kept: nothing skips the RAM while it holds older entries
  a_no_skip :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (s_valid && s_ready && !ram_write) |-> (ram_empty && !pending_reg));

  a_empty_flags :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (held_reg != 2'd0));

endmodule

bind tmx_ram_1rw tmx_ram_1rw_sva u_tmx_ram_1rw_sva (
    .clk  (clk),
    .sleep(sleep),
    .en   (en)
);

bind tmx_ram_1r1w tmx_ram_1r1w_sva u_tmx_ram_1r1w_sva (
    .clk  (clk),
    .sleep(sleep),
    .ren  (ren),
    .wen  (wen)
);

bind tmx_fifo_ram tmx_fifo_ram_sva #(
    .DEPTH(DEPTH)
) u_tmx_fifo_ram_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .ram_read   (ram_read),
    .ram_write  (ram_write),
    .ram_empty  (ram_empty),
    .held_reg   (held_reg),
    .pending_reg(pending_reg),
    .count      (count)
);
