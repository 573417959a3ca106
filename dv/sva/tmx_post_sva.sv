// Post-processor checks: output handshake, beat sizes, reset behaviour and
// parameter parities that must not change under a block in use.
module tmx_post_sva (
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
    input logic m_prm_free_valid,
    input logic m_prm_free_par,
    input logic stall_store
);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (m_out_valid && !m_out_ready) |=> m_out_valid &&
      $stable(
      {m_out_data, m_out_bytes, m_out_last}
  ))
  else $error("tmx_post: output beat changed while stalled");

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

bind tmx_post tmx_post_sva u_post_sva (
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
    .m_prm_free_valid(m_prm_free_valid),
    .m_prm_free_par  (m_prm_free_par),
    .stall_store     (stall_store)
);
