// Scratchpad checks, bound into every tmx_spm instance
module tmx_spm_sva #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    sleep,
    s_step_valid,
    s_step_half,
    s_step_aload,
    s_step_k,
    s_step_tag,
    m_line_valid,
    m_line_aload,
    m_line_a,
    m_line_b,
    m_line_tag,
    s_spw_valid,
    s_spw_ready,
    s_spw_half,
    s_spw_row,
    s_spw_slice,
    s_spw_data,
    s_ssw_valid,
    s_ssw_ready,
    s_ssw_half,
    s_ssw_op,
    s_ssw_grp,
    s_ssw_slice,
    s_ssw_data,
    m_scale_a,
    m_scale_b,
    scale_read,
    s_pre_valid,
    s_pre_half,
    s_pre_ti,
    s_pre_line,
    m_line_a2,
    s_isw_valid,
    s_isw_ready,
    s_isw_half,
    s_isw_grp,
    s_isw_slice,
    s_isw_data,
    m_idx,
    index_read,
    index_write,
    stall_bank
);

  `include "tmx_defs.vh"

  localparam integer PORTS = 4;
  localparam integer SHADOW_LINES = 4 * BLK * SLICES;
  localparam integer SCALE_RAMS = 4;
  localparam integer SHADOW_SCALES = SCALE_RAMS * SUB * SLICES;
  localparam integer SHADOW_INDEX = 2 * SUB * SSLICES;

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic sleep;
  input logic s_step_valid;
  input logic s_step_half;
  input logic s_step_aload;
  input logic [SLICE_W-1:0] s_step_k;
  input logic [TAG_W-1:0] s_step_tag;
  input logic m_line_valid;
  input logic m_line_aload;
  input logic [LANES*LINE_W-1:0] m_line_a;
  input logic [LANES*LINE_W-1:0] m_line_b;
  input logic [TAG_W-1:0] m_line_tag;
  input logic [PORTS-1:0] s_spw_valid;
  input logic [PORTS-1:0] s_spw_ready;
  input logic [PORTS-1:0] s_spw_half;
  input logic [PORTS*BLK_W-1:0] s_spw_row;
  input logic [PORTS*SLICE_W-1:0] s_spw_slice;
  input logic [PORTS*LINE_W-1:0] s_spw_data;
  input logic s_ssw_valid;
  input logic s_ssw_ready;
  input logic s_ssw_half;
  input logic s_ssw_op;
  input logic [SUB_W-1:0] s_ssw_grp;
  input logic [SLICE_W-1:0] s_ssw_slice;
  input logic [SCL_LINE_W-1:0] s_ssw_data;
  input logic [SCL_LINE_W-1:0] m_scale_a;
  input logic [SCL_LINE_W-1:0] m_scale_b;
  input logic [SCALE_RAMS-1:0] scale_read;
  input logic s_pre_valid;
  input logic s_pre_half;
  input logic [SUB_W-1:0] s_pre_ti;
  input logic [SLICE_W-1:0] s_pre_line;
  input logic [LANES*LINE_W-1:0] m_line_a2;
  input logic s_isw_valid;
  input logic s_isw_ready;
  input logic s_isw_half;
  input logic [SUB_W-1:0] s_isw_grp;
  input logic [SSLICE_W-1:0] s_isw_slice;
  input logic [IDX_LINE_W-1:0] s_isw_data;
  input logic [IDX_LINE_W-1:0] m_idx;
  input logic [1:0] index_read;
  input logic [1:0] index_write;
  input logic stall_bank;

  // Reference placement, written from the mapping rule and not from the RTL
  function automatic integer line_index(input logic half, input logic opb, input integer row,
                                        input integer slice);
    line_index = ((((half ? 2 : 0) + (opb ? 1 : 0)) * BLK + row) * SLICES) + slice;
  endfunction

  function automatic integer bank_of(input logic half, input logic opb, input integer row,
                                     input integer slice);
    bank_of = ((half ? 2 : 0) + (opb ? 1 : 0)) * LANES + ((row + slice) % LANES);
  endfunction

  // Ports 0 and 1 carry A lines, ports 2 and 3 carry B lines
  wire [PORTS-1:0] port_opb = 4'b1100;
  wire [PORTS-1:0] accept = s_spw_valid & s_spw_ready;
  wire [SUB_W-1:0] step_ti = s_step_tag[T_TI+:SUB_W];
  wire [SUB_W-1:0] step_tj = s_step_tag[T_TJ+:SUB_W];
  wire step_sparse = s_step_tag[T_SPARSE];
  wire step_zero_high = s_step_tag[T_SPZHI];

  // Banks read by the step and the A pre-read in this cycle
  logic [SPM_BANKS-1:0] read_banks;
  always_comb begin
    read_banks = '0;
    for (int b = 0; b < LANES; b++) begin
      if (s_step_valid && s_step_aload) read_banks[(s_step_half?2 : 0)*LANES+b] = 1'b1;
      if (s_step_valid) read_banks[(s_step_half?3 : 1)*LANES+b] = 1'b1;
      if (s_pre_valid) read_banks[(s_pre_half?2 : 0)*LANES+b] = 1'b1;
    end
  end

  integer write_bank[PORTS];
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      write_bank[p] = bank_of(
        s_spw_half[p],
        port_opb[p],
        int'(s_spw_row[p*BLK_W+:BLK_W]),
        int'(s_spw_slice[p*SLICE_W+:SLICE_W])
      );
    end
  end

  // Bank arbitration
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_no_read_write :
    assert property (@(posedge clk) !(rst_n && accept[p] && read_banks[write_bank[p]]));

    a_stable :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        s_spw_valid[p] && !s_spw_ready[p] |=> s_spw_valid[p] &&
        $stable(
        s_spw_half[p]
    ) && $stable(
        s_spw_row[p*BLK_W+:BLK_W]
    ) && $stable(
        s_spw_slice[p*SLICE_W+:SLICE_W]
    ) && $stable(
        s_spw_data[p*LINE_W+:LINE_W]
    ));

    a_reset_closed :
    assert property (@(posedge clk) !rst_n |-> !s_spw_ready[p]);

    a_no_write_asleep :
    assert property (@(posedge clk) sleep |-> !accept[p]);
  end

  // Each pair shares its operand's banks, and the lower port wins
  for (genvar q = 0; q < PORTS; q += 2) begin : g_pair
    a_one_writer :
    assert property (@(posedge clk)
        !(rst_n && accept[q] && accept[q+1] && (write_bank[q] == write_bank[q+1])));

    a_first_progress :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        s_spw_valid[q] && !sleep && !read_banks[write_bank[q]] |-> s_spw_ready[q]);

    a_second_progress :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        s_spw_valid[q+1] && !sleep && !read_banks[write_bank[q+1]] &&
        !(s_spw_valid[q] && write_bank[q] == write_bank[q+1]) |-> s_spw_ready[q+1]);
  end

  // Scale RAMs read by the step in this cycle: A on MX A-load steps, B on
  // every MX step, each in the step's half
  function automatic bit is_mx(input logic [FMT_W-1:0] fmt);
    return fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2 || fmt == FMT_MXFP4;
  endfunction

  wire step_mx_a = is_mx(s_step_tag[T_FMT_A+:FMT_W]);
  wire step_mx_b = is_mx(s_step_tag[T_FMT_B+:FMT_W]);
  logic [SCALE_RAMS-1:0] scale_reads;
  always_comb begin
    scale_reads = '0;
    if (s_step_valid && s_step_aload && step_mx_a) scale_reads[2*s_step_half+SCL_OP_A] = 1'b1;
    if (s_step_valid && step_mx_b) scale_reads[2*s_step_half+SCL_OP_B] = 1'b1;
  end

  wire [1:0] scale_ram = {s_ssw_half, s_ssw_op};
  wire scale_conflict = s_ssw_valid && scale_reads[scale_ram];
  wire scale_accept = s_ssw_valid && s_ssw_ready;

  // Index RAMs read by the step in this cycle: every sparse step, in its half
  logic [1:0] index_reads;
  always_comb begin
    index_reads = '0;
    if (s_step_valid && step_sparse) index_reads[s_step_half] = 1'b1;
  end

  wire  index_conflict = s_isw_valid && index_reads[s_isw_half];
  wire  index_accept = s_isw_valid && s_isw_ready;

  logic stall_expect;
  always_comb begin
    stall_expect = scale_conflict || index_conflict;
    for (int p = 0; p < PORTS; p++) begin
      if (s_spw_valid[p] && read_banks[write_bank[p]]) stall_expect = 1'b1;
    end
  end

  a_stall_bank :
  assert property (@(posedge clk) disable iff (!rst_n || flush) stall_bank == stall_expect);

  // Scale store port. Both scale loads of a half finish before its first
  // step, so a scale write never meets a compute read of its RAM.
  a_ssw_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !scale_conflict);

  a_ssw_no_read_write :
  assert property (@(posedge clk) !(rst_n && scale_accept && scale_reads[scale_ram]));

  a_ssw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_ssw_valid && !s_ssw_ready |=> s_ssw_valid && $stable(
      {s_ssw_half, s_ssw_op, s_ssw_grp, s_ssw_slice, s_ssw_data}
  ));

  a_ssw_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !s_ssw_ready);

  a_ssw_no_write_asleep :
  assert property (@(posedge clk) sleep |-> !scale_accept);

  a_ssw_progress :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_ssw_valid && !sleep && !scale_reads[scale_ram] |-> s_ssw_ready);

  // Scale RAMs are read on MX steps only
  a_scale_reads :
  assert property (@(posedge clk) disable iff (!rst_n || flush) scale_read == scale_reads);

  // Index store port. The index tile belongs to the B side of its half, so
  // an index write never meets a sparse step of that half.
  a_isw_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !index_conflict);

  a_isw_no_read_write :
  assert property (@(posedge clk) !(rst_n && index_accept && index_reads[s_isw_half]));

  a_isw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_isw_valid && !s_isw_ready |=> s_isw_valid && $stable(
      {s_isw_half, s_isw_grp, s_isw_slice, s_isw_data}
  ));

  a_isw_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !s_isw_ready);

  a_isw_no_write_asleep :
  assert property (@(posedge clk) sleep |-> !index_accept);

  a_isw_progress :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_isw_valid && !sleep && !index_reads[s_isw_half] |-> s_isw_ready);

  // Index RAMs are read on sparse steps only, written only through the port,
  // and never touched while asleep
  a_index_reads :
  assert property (@(posedge clk) disable iff (!rst_n || flush) index_read == index_reads);

  a_index_writes :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      index_write == (index_accept ? (s_isw_half ? 2'b10 : 2'b01) : 2'b00));

  a_index_asleep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sleep |-> index_read == 2'b00 && index_write == 2'b00);

  // Sparse steps and the A pre-read. A sparse A-load step follows its
  // pre-read of line 2ks in the next cycle, in the same half and sub-tile row.
  a_sparse_formats :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_step_valid && step_sparse |-> (s_step_tag[T_FMT_A+:FMT_W] == FMT_INT8 &&
      s_step_tag[T_FMT_B+:FMT_W] == FMT_INT8) || ((s_step_tag[T_FMT_A+:FMT_W] == FMT_E4M3 ||
      s_step_tag[T_FMT_A+:FMT_W] == FMT_E5M2) && (s_step_tag[T_FMT_B+:FMT_W] == FMT_E4M3 ||
      s_step_tag[T_FMT_B+:FMT_W] == FMT_E5M2)));

  a_sparse_slice :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_step_valid && step_sparse |-> int'(s_step_k) < SSLICES);

  a_zero_high_sparse :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_step_valid && step_zero_high |-> step_sparse);

  a_pre_then_aload :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_pre_valid |=> s_step_valid && s_step_aload && step_sparse &&
      s_step_half == $past(
      s_pre_half
  ) && step_ti == $past(
      s_pre_ti
  ) && 2 * int'(s_step_k) == int'($past(
      s_pre_line
  )));

  a_aload_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_step_valid && s_step_aload && step_sparse && $past(
      rst_n && !flush
  ) |-> $past(
      s_pre_valid
  ));

  a_pre_alone :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_pre_valid |-> !(s_step_valid && s_step_aload));

  a_pre_line_even :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s_pre_valid |-> !s_pre_line[0]);

  a_no_pre_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> !s_pre_valid);

  // Step timing
  a_no_step_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> !s_step_valid);

  a_line_follows_step :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_step_valid |=> m_line_valid && m_line_tag == $past(
      s_step_tag
  ) && m_line_aload == $past(
      s_step_aload
  ));

  a_no_line_without_step :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !s_step_valid |=> !m_line_valid);

  // Shadow copy of every line, to check what compute reads
  logic [LINE_W-1:0] shadow_data[SHADOW_LINES];
  logic [SHADOW_LINES-1:0] shadow_written;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_written <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (accept[p]) begin
          automatic
          integer
          index = line_index(
              s_spw_half[p],
              port_opb[p],
              int'(s_spw_row[p*BLK_W+:BLK_W]),
              int'(s_spw_slice[p*SLICE_W+:SLICE_W])
          );
          shadow_data[index] <= s_spw_data[p*LINE_W+:LINE_W];
          shadow_written[index] <= 1'b1;
        end
      end
    end
  end

  // Shadow copy of the scale store
  function automatic integer scale_index(input logic half, input logic opb, input integer group,
                                         input integer slice);
    scale_index = (((half ? 2 : 0) + (opb ? 1 : 0)) * SUB + group) * SLICES + slice;
  endfunction

  logic [SCL_LINE_W-1:0] shadow_scale[SHADOW_SCALES];
  logic [SHADOW_SCALES-1:0] shadow_scale_written;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_scale_written <= '0;
    end else if (scale_accept) begin
      automatic
      integer
      index = scale_index(
          s_ssw_half, s_ssw_op, int'(s_ssw_grp), int'(s_ssw_slice)
      );
      shadow_scale[index] <= s_ssw_data;
      shadow_scale_written[index] <= 1'b1;
    end
  end

  logic [SCL_LINE_W-1:0] expect_scale_a;
  logic [SCL_LINE_W-1:0] expect_scale_b;
  logic check_scale_a;
  logic check_scale_b;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      check_scale_a <= 1'b0;
      check_scale_b <= 1'b0;
    end else begin
      automatic integer index_a = scale_index(s_step_half, 1'b0, int'(step_ti), int'(s_step_k));
      automatic integer index_b = scale_index(s_step_half, 1'b1, int'(step_tj), int'(s_step_k));
      check_scale_a <= 1'b0;
      check_scale_b <= 1'b0;
      if (s_step_valid && s_step_aload && step_mx_a && (s_step_tag[T_ROWM+:LANES] != '0)) begin
        a_scale_a_written :
        assert (shadow_scale_written[index_a])
        else
          $error(
              "tmx_spm: A scale line %0d of slice %0d read before it was written", step_ti, s_step_k
          );
        check_scale_a  <= 1'b1;
        expect_scale_a <= shadow_scale[index_a];
      end
      if (s_step_valid && step_mx_b && (s_step_tag[T_COLM+:LANES] != '0)) begin
        a_scale_b_written :
        assert (shadow_scale_written[index_b])
        else
          $error(
              "tmx_spm: B scale line %0d of slice %0d read before it was written", step_tj, s_step_k
          );
        check_scale_b  <= 1'b1;
        expect_scale_b <= shadow_scale[index_b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      if (check_scale_a) begin
        a_scale_a_data :
        assert (m_scale_a == expect_scale_a)
        else $error("tmx_spm: wrong A scale line");
      end
      if (check_scale_b) begin
        a_scale_b_data :
        assert (m_scale_b == expect_scale_b)
        else $error("tmx_spm: wrong B scale line");
      end
    end
  end

  // Shadow copy of the index store
  function automatic integer index_line(input logic half, input integer group, input integer slice);
    index_line = ((half ? 1 : 0) * SUB + group) * SSLICES + slice;
  endfunction

  logic [IDX_LINE_W-1:0] shadow_index[SHADOW_INDEX];
  logic [SHADOW_INDEX-1:0] shadow_index_written;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_index_written <= '0;
    end else if (index_accept) begin
      automatic integer index = index_line(s_isw_half, int'(s_isw_grp), int'(s_isw_slice));
      shadow_index[index] <= s_isw_data;
      shadow_index_written[index] <= 1'b1;
    end
  end

  // Expected index bits one cycle after a sparse step, per column in the mask
  logic [IDX_LINE_W-1:0] expect_idx;
  logic [LANES-1:0] check_idx;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      check_idx <= '0;
    end else begin
      automatic integer index = index_line(s_step_half, int'(step_tj), int'(s_step_k));
      check_idx <= '0;
      if (s_step_valid && step_sparse && (s_step_tag[T_COLM+:LANES] != '0)) begin
        a_index_written :
        assert (shadow_index_written[index])
        else
          $error(
              "tmx_spm: index line %0d of sparse slice %0d read before it was written",
              step_tj,
              s_step_k
          );
        check_idx  <= s_step_tag[T_COLM+:LANES];
        expect_idx <= shadow_index[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int j = 0; j < LANES; j++) begin
        if (check_idx[j]) begin
          a_index_data :
          assert (m_idx[j*SPIDX_W+:SPIDX_W] == expect_idx[j*SPIDX_W+:SPIDX_W])
          else $error("tmx_spm: lane column %0d got the wrong index bits", j);
        end
      end
    end
  end

  // Expected lines one cycle after the step, checked only for lanes in the
  // masks. A sparse A-load step presents line 2ks on m_line_a and line 2ks + 1
  // on m_line_a2, and the upper one is checked only when it lies within K.
  logic [LANES*LINE_W-1:0] expect_a;
  logic [LANES*LINE_W-1:0] expect_a2;
  logic [LANES*LINE_W-1:0] expect_b;
  logic [LANES-1:0] check_a;
  logic [LANES-1:0] check_a2;
  logic [LANES-1:0] check_b;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      check_a  <= '0;
      check_a2 <= '0;
      check_b  <= '0;
    end else begin
      check_a  <= '0;
      check_a2 <= '0;
      check_b  <= '0;
      if (s_step_valid) begin
        for (int i = 0; i < LANES; i++) begin
          automatic integer row_a = int'(step_ti) * LANES + i;
          automatic integer row_b = int'(step_tj) * LANES + i;
          automatic integer slice_a = step_sparse ? 2 * int'(s_step_k) : int'(s_step_k);
          automatic integer index_a = line_index(s_step_half, 1'b0, row_a, slice_a);
          automatic integer index_a2 = line_index(s_step_half, 1'b0, row_a, slice_a + 1);
          automatic integer index_b = line_index(s_step_half, 1'b1, row_b, int'(s_step_k));
          if (s_step_aload && s_step_tag[T_ROWM+i]) begin
            a_a_line_written :
            assert (shadow_written[index_a])
            else
              $error(
                  "tmx_spm: A line of row %0d slice %0d read before it was written", row_a, slice_a
              );
            check_a[i] <= 1'b1;
            expect_a[i*LINE_W+:LINE_W] <= shadow_data[index_a];
          end
          if (s_step_aload && step_sparse && !step_zero_high && s_step_tag[T_ROWM+i]) begin
            a_a2_line_written :
            assert (shadow_written[index_a2])
            else
              $error(
                  "tmx_spm: A line of row %0d slice %0d read before it was written",
                  row_a,
                  slice_a + 1
              );
            check_a2[i] <= 1'b1;
            expect_a2[i*LINE_W+:LINE_W] <= shadow_data[index_a2];
          end
          if (s_step_tag[T_COLM+i]) begin
            a_b_line_written :
            assert (shadow_written[index_b])
            else
              $error(
                  "tmx_spm: B line of row %0d slice %0d read before it was written", row_b, s_step_k
              );
            check_b[i] <= 1'b1;
            expect_b[i*LINE_W+:LINE_W] <= shadow_data[index_b];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int i = 0; i < LANES; i++) begin
        if (check_a[i]) begin
          a_a_line_data :
          assert (m_line_a[i*LINE_W+:LINE_W] == expect_a[i*LINE_W+:LINE_W])
          else $error("tmx_spm: lane row %0d got the wrong A line", i);
        end
        if (check_a2[i]) begin
          a_a2_line_data :
          assert (m_line_a2[i*LINE_W+:LINE_W] == expect_a2[i*LINE_W+:LINE_W])
          else $error("tmx_spm: lane row %0d got the wrong upper A line", i);
        end
        if (check_b[i]) begin
          a_b_line_data :
          assert (m_line_b[i*LINE_W+:LINE_W] == expect_b[i*LINE_W+:LINE_W])
          else $error("tmx_spm: lane column %0d got the wrong B line", i);
        end
      end
    end
  end

endmodule

bind tmx_spm tmx_spm_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_spm_sva (.*);
