// Post-processor checks: output and scale record handshakes, beat sizes,
// reset behaviour, parameter parities that must not change under a block in
// use, and the MX segment queue
module tmx_post_sva #(
    parameter integer SOUT_W = 32,
    parameter integer SOUT_CNT_W = 3,
    parameter integer SOUT_BYTES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic s_blk_valid,
    input logic s_blk_par,
    input logic s_prm_valid,
    input logic s_prm_par,
    input logic s_drn_valid,
    input logic s_drn_ready,
    input logic s_drn_par,
    input logic m_out_valid,
    input logic m_out_ready,
    input logic [511:0] m_out_data,
    input logic [6:0] m_out_bytes,
    input logic m_out_last,
    input logic m_sout_valid,
    input logic m_sout_ready,
    input logic [SOUT_W-1:0] m_sout_data,
    input logic [SOUT_CNT_W-1:0] m_sout_count,
    input logic m_prm_free_valid,
    input logic m_prm_free_par,
    input logic stall_store,
    input logic skid_valid
);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (m_out_valid && !m_out_ready) |=> m_out_valid &&
      $stable(
      {m_out_data, m_out_bytes, m_out_last}
  ))
  else $error("tmx_post: output beat changed while stalled");

  a_sout_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (m_sout_valid && !m_sout_ready) |=> m_sout_valid && $stable(
      {m_sout_data, m_sout_count}
  ))
  else $error("tmx_post: scale record changed while stalled");

  // The count range check is constant in the layout build, whose rows hold
  // one MX block
  /* verilator lint_off CMPCONST */
  a_sout_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sout_valid |-> m_sout_count != 0 && 32'(m_sout_count) <= SOUT_BYTES && !$isunknown(
      {m_sout_data, m_sout_count}
  ))
  else $error("tmx_post: scale record of %0d bytes", m_sout_count);
  /* verilator lint_on CMPCONST */

  // The drain ready is a flop: it falls only after a segment has waited in
  // the skid register, and never in the cycle the output stalls
  a_ready_skid :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_drn_ready == (!skid_valid && rst_n && !flush))
  else $error("tmx_post: drain ready does not follow the skid register");

  a_skid_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (s_drn_valid && s_drn_ready && m_out_valid && !m_out_ready) |=> !s_drn_ready)
  else $error("tmx_post: segment taken in a stall without the skid register");

  a_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_out_valid |-> m_out_bytes >= 1 && m_out_bytes <= 64)
  else $error("tmx_post: beat of %0d bytes", m_out_bytes);

  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_out_valid, m_prm_free_valid, s_drn_ready, stall_store}
  ))
  else $error("tmx_post: unknown valid, ready or stall");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_out_valid |-> !$isunknown(
      {m_out_data, m_out_bytes, m_out_last}
  ))
  else $error("tmx_post: unknown value on a valid beat");

  a_known_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_prm_free_valid |-> !$isunknown(
      m_prm_free_par
  ))
  else $error("tmx_post: unknown released parity");

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_drn_ready)
  else $error("tmx_post: drain accepted during reset");

  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall_store == (m_out_valid && !m_out_ready))
  else $error("tmx_post: stall counter event without a stalled beat");

  // A parity is in use from its first segment until its release
  logic [1:0] busy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (m_prm_free_valid && m_prm_free_par == p[0]) begin
          busy_reg[p] <= 1'b0;
        end else if (s_drn_valid && s_drn_ready && s_drn_par == p[0]) begin
          busy_reg[p] <= 1'b1;
        end
      end
    end
  end

  a_prm_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_prm_valid |-> !busy_reg[s_prm_par])
  else $error("tmx_post: parameters loaded into parity %0d while in use", s_prm_par);

  a_blk_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s_blk_valid |-> !busy_reg[s_blk_par])
  else $error("tmx_post: block information of parity %0d replaced while in use", s_blk_par);

endmodule

bind tmx_post tmx_post_sva #(
    .SOUT_W    (SOUT_W),
    .SOUT_CNT_W(SOUT_CNT_W),
    .SOUT_BYTES(SOUT_BYTES)
) u_post_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .s_blk_valid     (s_blk_valid),
    .s_blk_par       (s_blk_par),
    .s_prm_valid     (s_prm_valid),
    .s_prm_par       (s_prm_par),
    .s_drn_valid     (s_drn_valid),
    .s_drn_ready     (s_drn_ready),
    .s_drn_par       (s_drn_par),
    .m_out_valid     (m_out_valid),
    .m_out_ready     (m_out_ready),
    .m_out_data      (m_out_data),
    .m_out_bytes     (m_out_bytes),
    .m_out_last      (m_out_last),
    .m_sout_valid    (m_sout_valid),
    .m_sout_ready    (m_sout_ready),
    .m_sout_data     (m_sout_data),
    .m_sout_count    (m_sout_count),
    .m_prm_free_valid(m_prm_free_valid),
    .m_prm_free_par  (m_prm_free_par),
    .stall_store     (stall_store),
    .skid_valid      (skid_valid_reg)
);

// MX segment queue and scale record buffer
module tmx_post_mx_sva #(
    parameter integer DEPTH = 8,
    parameter integer PTR_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic sleep,
    input logic advance,
    input logic stall,
    input logic write,
    input logic read,
    input logic [PTR_W:0] write_ptr,
    input logic [PTR_W:0] release_ptr,
    input logic [PTR_W:0] read_ptr,
    input logic [PTR_W:0] info_write,
    input logic [PTR_W:0] info_read,
    input logic [1:0] rec_count,
    input logic record_push
);

  // Entries between two pointers of slot and lap bit
  function automatic int span(logic [PTR_W:0] head, logic [PTR_W:0] tail);
    int slots = int'(head[PTR_W-1:0]) - int'(tail[PTR_W-1:0]);
    return (head[PTR_W] != tail[PTR_W]) ? slots + DEPTH : slots;
  endfunction

  int held;
  int released;
  int blocks;
  assign held = span(write_ptr, read_ptr);
  assign released = span(release_ptr, read_ptr);
  assign blocks = span(info_write, info_read);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_ptr[PTR_W-1:0]) < DEPTH && 32'(release_ptr[PTR_W-1:0]) < DEPTH &&
      32'(read_ptr[PTR_W-1:0]) < DEPTH && 32'(info_write[PTR_W-1:0]) < DEPTH &&
      32'(info_read[PTR_W-1:0]) < DEPTH)
  else $error("tmx_post_mx: queue pointer past the last slot");

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n || flush) held >= 0 && held <= DEPTH)
  else $error("tmx_post_mx: %0d segments held in a queue of %0d", held, DEPTH);

  // The queue RAM returns undefined data for a read of the slot written in
  // the same cycle
  a_queue_slot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (write && read) |-> write_ptr[PTR_W-1:0] != read_ptr[PTR_W-1:0])
  else $error("tmx_post_mx: queue slot %0d written and read in one cycle", read_ptr[PTR_W-1:0]);

  a_queue_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> !write && !read)
  else $error("tmx_post_mx: queue accessed while asleep");

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) released >= 0 && released <= held)
  else $error("tmx_post_mx: release pointer outside the queue");

  a_info_depth :
  assert property (@(posedge clk) disable iff (!rst_n || flush) blocks >= 0 && blocks <= DEPTH)
  else $error("tmx_post_mx: %0d block exponents held", blocks);

  a_record_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush) record_push |-> rec_count != 2'd2)
  else $error("tmx_post_mx: scale record pushed into a full buffer");

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rec_count <= 2'd2)
  else $error("tmx_post_mx: record count %0d", rec_count);

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n || flush) stall |-> !advance)
  else $error("tmx_post_mx: pipeline advanced while a record was blocked");

endmodule

bind tmx_post_mx tmx_post_mx_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_mx_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .sleep      (sleep),
    .advance    (advance),
    .stall      (stall),
    .write      (write),
    .read       (read),
    .write_ptr  (write_ptr_reg),
    .release_ptr(release_ptr_reg),
    .read_ptr   (read_ptr_reg),
    .info_write (info_write_reg),
    .info_read  (info_read_reg),
    .rec_count  (rec_count_reg),
    .record_push(record_push)
);
