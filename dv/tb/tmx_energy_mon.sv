// Port monitors for the stall counter and read-hold tests

// Bank stalls and same-bank line pairs at the scratchpad ports
module tmx_energy_spm_mon #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    s_step_valid,
    s_step_half,
    s_step_aload,
    s_spw_valid,
    s_spw_half,
    s_spw_row,
    s_spw_slice,
    s_ssw_valid,
    s_ssw_half,
    s_ssw_op,
    stall_bank
);
  import tmx_tb_pkg::*;

  `include "tmx_defs.vh"

  localparam integer PORTS = 4;

  input wire clk;
  input wire rst_n;
  input wire s_step_valid;
  input wire s_step_half;
  input wire s_step_aload;
  input wire [PORTS-1:0] s_spw_valid;
  input wire [PORTS-1:0] s_spw_half;
  input wire [PORTS*BLK_W-1:0] s_spw_row;
  input wire [PORTS*SLICE_W-1:0] s_spw_slice;
  input wire s_ssw_valid;
  input wire s_ssw_half;
  input wire s_ssw_op;
  input wire stall_bank;

  function automatic int bank_of(int port);
    int row = int'(s_spw_row[port*BLK_W+:BLK_W]);
    int slice = int'(s_spw_slice[port*SLICE_W+:SLICE_W]);
    return (row + slice) & (LANES - 1);
  endfunction

  // Compute reads every bank of the B group on each step and the A group on
  // A-load steps, and the matching scale store with them.
  function automatic bit read_hits(bit half, bit operand_b);
    return s_step_valid && (s_step_half == half) && (operand_b || s_step_aload);
  endfunction

  function automatic bit bank_wait();
    for (int p = 0; p < PORTS; p++) if (s_spw_valid[p] && read_hits(s_spw_half[p], p >= 2)) return 1'b1;
    return s_ssw_valid && read_hits(s_ssw_half, s_ssw_op == SCL_OP_B);
  endfunction

  // Ports 0 and 1 write A, ports 2 and 3 write B
  function automatic bit pair_clash(int pair);
    int low = 2 * pair;
    return s_spw_valid[low] && s_spw_valid[low+1] && (s_spw_half[low] == s_spw_half[low+1]) &&
        (bank_of(low) == bank_of(low + 1)) && !read_hits(s_spw_half[low], pair == 1);
  endfunction

  longint now;
  bit trace = $test$plusargs("SPM_TRACE");
  bit pair_reg[2];
  bit pair_half_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      pair_reg[0] <= 1'b0;
      pair_reg[1] <= 1'b0;
    end else begin
      now <= now + 1;
      tmx_energy_probe::clock = now;
      if (s_step_valid) begin
        if (tmx_energy_probe::first_step < 0) tmx_energy_probe::first_step = now;
        tmx_energy_probe::last_step = now;
      end
      if (tmx_energy_probe::enabled) begin
        if (bank_wait()) tmx_energy_probe::add_bank(now);
        if (stall_bank) tmx_energy_probe::actual_bank.push_back(now);
      end

      if (trace && (s_spw_valid != 0 || s_step_valid))
        for (int p = 0; p < PORTS; p++)
        if (s_spw_valid[p])
          $display("TRACE spm: %0d port %0d half %0d row %0d slice %0d bank %0d step %0d half %0d aload %0d",
                   now, p, s_spw_half[p], s_spw_row[p*BLK_W+:BLK_W],
                   s_spw_slice[p*SLICE_W+:SLICE_W], bank_of(p), s_step_valid, s_step_half,
                   s_step_aload);

      // Same-bank pair, then a compute read while the upper line still waits
      for (int pair = 0; pair < 2; pair++) begin
        if (tmx_energy_probe::enabled && s_spw_valid[2*pair] && s_spw_valid[2*pair+1])
          tmx_energy_probe::two_line_writes++;
        if (tmx_energy_probe::enabled && pair_clash(pair)) tmx_energy_probe::pairs++;
        if (tmx_energy_probe::enabled && pair_reg[pair] && s_spw_valid[2*pair+1] &&
            read_hits(pair_half_reg[pair], pair == 1))
          tmx_energy_probe::pairs_then_read++;
        pair_reg[pair] <= pair_clash(pair);
        pair_half_reg[pair] <= s_spw_half[2*pair];
      end
    end
  end
endmodule

// Load stalls from the sequencer's commands, the DMA's reports and the steps
module tmx_energy_seq_mon #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    s_job_valid,
    s_job_ready,
    s_job_data,
    m_ld_valid,
    m_ld_ready,
    m_ld_cmd,
    s_ld_bdone_valid,
    s_ld_bdone_half,
    s_ld_agrp_valid,
    s_ld_agrp_half,
    s_ld_pdone_valid,
    s_ld_pdone_par,
    s_ld_sdone_valid,
    s_ld_sdone_half,
    s_ld_cdone_valid,
    s_pc_done,
    s_pc_entry,
    m_step_valid,
    m_step_half,
    m_step_k,
    m_step_tag,
    stall_load
);
  import tmx_tb_pkg::*;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_job_valid;
  input wire s_job_ready;
  input wire [JOBD_W-1:0] s_job_data;
  input wire m_ld_valid;
  input wire m_ld_ready;
  input wire [LCMD_W-1:0] m_ld_cmd;
  input wire s_ld_bdone_valid;
  input wire s_ld_bdone_half;
  input wire s_ld_agrp_valid;
  input wire s_ld_agrp_half;
  input wire s_ld_pdone_valid;
  input wire s_ld_pdone_par;
  input wire s_ld_sdone_valid;
  input wire s_ld_sdone_half;
  input wire s_ld_cdone_valid;
  input wire s_pc_done;
  input wire [ENTRY_W-1:0] s_pc_entry;
  input wire m_step_valid;
  input wire m_step_half;
  input wire [SLICE_W-1:0] m_step_k;
  input wire [TAG_W-1:0] m_step_tag;
  input wire stall_load;

  // Loads in flight or done, oldest first
  tmx_chunk_load chunks[2][$];
  tmx_block_load params[2][$];
  tmx_block_load priors[$];

  // Step being waited for
  tmx_chunk_load chunk;
  tmx_block_load block_param;
  tmx_block_load block_prior;
  longint accepted[int];
  longint now;
  bit trace = $test$plusargs("STALL_TRACE");
  longint actual_run;
  longint last_step;
  bit have_step;
  bit last_half;
  int last_job;
  int last_par;
  longint last_order;
  // The last step of a prior C block's first chunk also waits for the whole
  // block's C, which shows only when the next chunk starts
  bit last_first_prior;
  tmx_block_load last_prior;
  longint last_start;
  longint last_ready;
  bit first_chunk;

  function automatic tmx_chunk_load chunk_for(bit half, int job, bit tile_b);
    tmx_chunk_load load;
    foreach (chunks[half][i])
    if (chunks[half][i].job == job && !(tile_b ? chunks[half][i].has_b : chunks[half][i].has_a))
      return chunks[half][i];
    load = new(job, now);
    chunks[half].push_back(load);
    return load;
  endfunction

  function automatic void command(bit [LCMD_W-1:0] cmd);
    int job = int'(cmd[L_JOB+:JOB_W]);
    bit half = cmd[L_HALF];
    int rows = int'(cmd[L_ROWS+:LROWS_W]);
    tmx_chunk_load load;
    tmx_block_load record;
    case (cmd[L_KIND+:LK_W])
      LD_A: begin
        load = chunk_for(half, job, 1'b0);
        load.has_a = 1'b1;
        load.groups = (rows + LANES - 1) / LANES;
      end
      LD_B: begin
        load = chunk_for(half, job, 1'b1);
        load.has_b = 1'b1;
      end
      LD_SCALE_A, LD_SCALE_B: begin
        if (chunks[half].size() == 0) begin
          tmx_energy_probe::note("scale load with no tile load on its half");
        end else begin
          load = chunks[half][chunks[half].size()-1];
          load.scales++;
        end
      end
      LD_PARAM: begin
        record = new(job);
        params[half].push_back(record);
      end
      LD_PRIOR: begin
        record = new(job);
        priors.push_back(record);
      end
      default: tmx_energy_probe::note("load command of an unknown kind");
    endcase
  endfunction

  function automatic void report_agrp(bit half, longint now);
    foreach (chunks[half][i])
    if (chunks[half][i].has_a && chunks[half][i].agrp.size() < chunks[half][i].groups) begin
      chunks[half][i].agrp.push_back(now);
      return;
    end
    tmx_energy_probe::note("A row group report with no A load waiting for it");
  endfunction

  function automatic void report_bdone(bit half, longint now);
    foreach (chunks[half][i])
    if (chunks[half][i].has_b && chunks[half][i].bdone < 0) begin
      chunks[half][i].bdone = now;
      return;
    end
    tmx_energy_probe::note("B report with no B load waiting for it");
  endfunction

  function automatic void report_sdone(bit half, longint now);
    foreach (chunks[half][i])
    if (chunks[half][i].sdone.size() < chunks[half][i].scales) begin
      chunks[half][i].sdone.push_back(now);
      return;
    end
    tmx_energy_probe::note("scale report with no scale load waiting for it");
  endfunction

  function automatic void report_param(bit par, longint now);
    foreach (params[par][i])
    if (params[par][i].done < 0) begin
      params[par][i].done = now;
      return;
    end
    tmx_energy_probe::note("parameter report with no load waiting for it");
  endfunction

  // One C load is out at a time, and the block that waits for it may
  // already have taken its record
  function automatic tmx_block_load prior_waiting();
    if (block_prior != null && block_prior.done < 0) return block_prior;
    foreach (priors[i]) if (priors[i].done < 0) return priors[i];
    return null;
  endfunction

  function automatic void report_prior(longint now);
    tmx_block_load record = prior_waiting();
    if (record == null) tmx_energy_probe::note("prior C report with no load waiting for it");
    else record.done = now;
  endfunction

  function automatic void report_entry(int entry, longint now);
    tmx_block_load record = prior_waiting();
    if (record == null) tmx_energy_probe::note("prior C entry report with no load waiting for it");
    else if (!record.entries.exists(entry)) record.entries[entry] = now;
  endfunction

  // A step is waited for from the cycle after the previous step, or after its
  // job reached the sequencer, until every load it needs has reported. The
  // report cycle itself still counts as a wait.
  function automatic void step(longint now);
    bit half = m_step_half;
    int job = int'(m_step_tag[T_JOB+:JOB_W]);
    int par = int'(m_step_tag[T_PAR]);
    int ti = int'(m_step_tag[T_TI+:SUB_W]);
    longint order = {m_step_tag[T_TI+:SUB_W], m_step_k, m_step_tag[T_KHALF], m_step_tag[T_TJ+:SUB_W]};
    bit new_chunk = !have_step || half != last_half || job != last_job || order <= last_order;
    bit new_block = !have_step || job != last_job || par != last_par;
    longint ready = 0;
    longint start = have_step ? last_step + 1 : 0;

    if (new_chunk && have_step && last_first_prior) begin
      longint from = (last_ready > last_start) ? last_ready : last_start;
      if (last_prior.done < 0)
        tmx_energy_probe::note($sformatf("first chunk of job %0d left before its C", last_job));
      else if (last_prior.done >= from && last_prior.done < last_step)
        tmx_energy_probe::add_load(from, last_prior.done);
    end
    if (new_block) first_chunk = 1'b1;
    else if (new_chunk) first_chunk = 1'b0;

    if (new_chunk) begin
      while (chunks[half].size() > 0 && chunks[half][0].started) void'(chunks[half].pop_front());
      if (chunks[half].size() == 0) begin
        tmx_energy_probe::note($sformatf("step of job %0d on half %0d with no load", job, half));
        chunk = null;
      end else begin
        chunk = chunks[half][0];
        chunk.started = 1'b1;
        if (chunk.job != job)
          tmx_energy_probe::note($sformatf("step of job %0d on a half loaded for job %0d", job,
                                           chunk.job));
      end
    end
    if (new_block) begin
      block_param = null;
      block_prior = null;
      if (params[par].size() > 0 && params[par][0].job == job) block_param = params[par].pop_front();
      if (priors.size() > 0 && priors[0].job == job) block_prior = priors.pop_front();
    end

    if (chunk != null) begin
      if (chunk.bdone < 0 || chunk.sdone.size() < chunk.scales || ti >= chunk.agrp.size())
        tmx_energy_probe::note($sformatf("step of job %0d row %0d issued before its loads", job, ti));
      if (chunk.bdone + 1 > ready) ready = chunk.bdone + 1;
      foreach (chunk.sdone[i]) if (chunk.sdone[i] + 1 > ready) ready = chunk.sdone[i] + 1;
      if (ti < chunk.agrp.size() && chunk.agrp[ti] + 1 > ready) ready = chunk.agrp[ti] + 1;
    end
    if (block_param != null && block_param.done + 1 > ready) ready = block_param.done + 1;
    // A first update of a prior C block waits for its entry's C or for the
    // whole block's C, whichever comes first
    if (block_prior != null && m_step_tag[T_INIT]) begin
      int entry = (ti << SUB_W) | int'(m_step_tag[T_TJ+:SUB_W]);
      longint written = block_prior.done;
      if (block_prior.entries.exists(entry) && (written < 0 || block_prior.entries[entry] < written))
        written = block_prior.entries[entry];
      if (written < 0)
        tmx_energy_probe::note($sformatf("first update of job %0d entry %0d before its C", job, entry));
      else if (written + 1 > ready) ready = written + 1;
    end

    if (accepted.exists(job) && accepted[job] + 1 > start) start = accepted[job] + 1;
    if (ready > now) ready = now;
    if (ready > start) tmx_energy_probe::add_load(start, ready - 1);
    if (trace && (ready > start || new_chunk))
      $display("TRACE load: step at %0d job %0d half %0d ti %0d chunk %0d block %0d wait %0d..%0d loads from %0d",
               now, job, half, ti, new_chunk, new_block, start, ready - 1,
               (chunk != null) ? chunk.issued : -1);
    if (new_chunk && chunk != null && chunk.issued > start)
      tmx_energy_probe::unclaimed_stalls += ((chunk.issued < ready) ? chunk.issued : ready) - start;

    last_first_prior = first_chunk && (block_prior != null);
    last_prior = block_prior;
    last_start = start;
    last_ready = ready;
    have_step = 1'b1;
    last_step = now;
    last_half = half;
    last_job = job;
    last_par = par;
    last_order = order;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
    if (!rst_n || flush || !tmx_energy_probe::enabled) begin
      chunks[0].delete();
      chunks[1].delete();
      params[0].delete();
      params[1].delete();
      priors.delete();
      accepted.delete();
      chunk = null;
      block_param = null;
      block_prior = null;
      last_prior = null;
      last_first_prior = 1'b0;
      first_chunk = 1'b0;
      have_step = 1'b0;
      actual_run = -1;
    end else begin
      if (s_job_valid && s_job_ready) accepted[int'(s_job_data[J_JOB+:JOB_W])] = now;
      if (m_ld_valid && m_ld_ready) command(m_ld_cmd);
      if (s_ld_agrp_valid) report_agrp(s_ld_agrp_half, now);
      if (s_ld_bdone_valid) report_bdone(s_ld_bdone_half, now);
      if (s_ld_sdone_valid) report_sdone(s_ld_sdone_half, now);
      if (s_ld_pdone_valid) report_param(s_ld_pdone_par, now);
      if (s_pc_done) report_entry(int'(s_pc_entry), now);
      if (s_ld_cdone_valid) report_prior(now);
      if (m_step_valid) step(now);
      if (stall_load) tmx_energy_probe::actual_load.push_back(now);
      if (trace && stall_load && actual_run < 0) actual_run = now;
      if (trace && !stall_load && actual_run >= 0) begin
        $display("TRACE load: design stall_load %0d..%0d", actual_run, now - 1);
        actual_run = -1;
      end
      if (trace && s_job_valid && s_job_ready)
        $display("TRACE load: job %0d accepted at %0d", s_job_data[J_JOB+:JOB_W], now);
      if (trace && m_ld_valid && m_ld_ready)
        $display("TRACE load: command kind %0d half %0d job %0d at %0d", m_ld_cmd[L_KIND+:LK_W],
                 m_ld_cmd[L_HALF], m_ld_cmd[L_JOB+:JOB_W], now);
    end
  end
endmodule

// Read data held back on the A and B streams, in consecutive cycles
module tmx_energy_axi_mon (
    input wire clk,
    input wire rst_n,
    input wire m_axi_rvalid,
    input wire m_axi_rready
);
  import tmx_tb_pkg::*;

  longint run;
  longint now;

  always @(posedge clk) begin
    if (!rst_n) now = 0;
    else now = now + 1;
    if (!rst_n || !tmx_energy_probe::enabled) begin
      run = 0;
    end else if (m_axi_rvalid && !m_axi_rready) begin
      run = run + 1;
      if (run > tmx_energy_probe::longest_hold) tmx_energy_probe::longest_hold = run;
      if (run == 2) begin
        tmx_energy_probe::double_holds++;
        if (tmx_energy_probe::first_double_hold < 0) tmx_energy_probe::first_double_hold = now;
      end
    end else begin
      run = 0;
    end
  end
endmodule

// Operand registers of one lane, which the lane's own clock samples
module tmx_energy_lane_mon #(
    parameter integer WIDTH = 256
) (
    input wire clk,
    input wire [WIDTH-1:0] a_value,
    input wire [WIDTH-1:0] b_value
);
  import tmx_tb_pkg::*;

  longint now;

  always @(posedge clk) begin
    now = now + 1;
    if (tmx_energy_probe::operand_watch) begin
      tmx_energy_probe::operand_samples++;
      if (a_value == '0 || b_value == '0) begin
        tmx_energy_probe::zero_operands++;
        if (tmx_energy_probe::first_zero_operand == "")
          tmx_energy_probe::first_zero_operand =
              $sformatf("%m at lane clock %0d (A %0d, B %0d)", now, a_value == '0, b_value == '0);
      end
    end
  end
endmodule

// Sleep and accesses of one RAM wrapper. The wrappers have no reset, so the
// test switches the watch on once the block is out of reset.
module tmx_energy_ram_mon (
    input wire clk,
    input wire sleep,
    input wire read_enable,
    input wire write_enable
);
  import tmx_tb_pkg::*;

  bit watching;
  bit asleep;
  bit woken;
  longint woke_at;
  longint now;

  initial tmx_energy_probe::ram_wrappers++;

  always @(posedge clk) begin
    now = now + 1;
    if (!tmx_energy_probe::ram_watch) begin
      if (watching && asleep) tmx_energy_probe::rams_asleep--;
      watching = 1'b0;
      asleep = 1'b0;
      woken = 1'b0;
    end else begin
      // Sleep level
      if (!watching) begin
        watching = 1'b1;
        asleep = 1'b0;
        woken = 1'b0;
      end
      if (sleep && !asleep) begin
        asleep = 1'b1;
        tmx_energy_probe::rams_asleep++;
      end else if (!sleep && asleep) begin
        asleep = 1'b0;
        woken = 1'b1;
        woke_at = now;
        tmx_energy_probe::rams_asleep--;
        tmx_energy_probe::ram_wakes++;
      end

      // Accesses against the sleep level of the same cycle
      if (read_enable || write_enable) begin
        if (sleep) begin
          tmx_energy_probe::ram_asleep_accesses++;
          if (tmx_energy_probe::ram_first_asleep_access == "")
            tmx_energy_probe::ram_first_asleep_access = $sformatf("%m at cycle %0d", now);
        end else if (woken) begin
          woken = 1'b0;
          tmx_energy_probe::ram_woken_accessed++;
          if (tmx_energy_probe::ram_shortest_wake_lead < 0 ||
              now - woke_at < tmx_energy_probe::ram_shortest_wake_lead)
            tmx_energy_probe::ram_shortest_wake_lead = now - woke_at;
        end
      end
    end
  end
endmodule

bind tmx_spm tmx_energy_spm_mon #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_energy_spm_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_step_valid(s_step_valid),
    .s_step_half (s_step_half),
    .s_step_aload(s_step_aload),
    .s_spw_valid (s_spw_valid),
    .s_spw_half  (s_spw_half),
    .s_spw_row   (s_spw_row),
    .s_spw_slice (s_spw_slice),
    .s_ssw_valid (s_ssw_valid),
    .s_ssw_half  (s_ssw_half),
    .s_ssw_op    (s_ssw_op),
    .stall_bank  (stall_bank)
);

bind tmx_seq tmx_energy_seq_mon #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_energy_seq_mon (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .s_job_valid     (s_job_valid),
    .s_job_ready     (s_job_ready),
    .s_job_data      (s_job_data),
    .m_ld_valid      (m_ld_valid),
    .m_ld_ready      (m_ld_ready),
    .m_ld_cmd        (m_ld_cmd),
    .s_ld_bdone_valid(s_ld_bdone_valid),
    .s_ld_bdone_half (s_ld_bdone_half),
    .s_ld_agrp_valid (s_ld_agrp_valid),
    .s_ld_agrp_half  (s_ld_agrp_half),
    .s_ld_pdone_valid(s_ld_pdone_valid),
    .s_ld_pdone_par  (s_ld_pdone_par),
    .s_ld_sdone_valid(s_ld_sdone_valid),
    .s_ld_sdone_half (s_ld_sdone_half),
    .s_ld_cdone_valid(s_ld_cdone_valid),
    .s_pc_done       (s_pc_done),
    .s_pc_entry      (s_pc_entry),
    .m_step_valid    (m_step_valid),
    .m_step_half     (m_step_half),
    .m_step_k        (m_step_k),
    .m_step_tag      (m_step_tag),
    .stall_load      (stall_load)
);

bind tmx_top tmx_energy_axi_mon u_energy_axi_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready)
);

bind tmx_ram_1rw tmx_energy_ram_mon u_energy_ram_mon (
    .clk         (clk),
    .sleep       (sleep),
    .read_enable (en),
    .write_enable(1'b0)
);

bind tmx_ram_1r1w tmx_energy_ram_mon u_energy_ram_mon (
    .clk         (clk),
    .sleep       (sleep),
    .read_enable (ren),
    .write_enable(wen)
);

bind tmx_lane tmx_energy_lane_mon u_energy_lane_mon (
    .clk    (clk),
    .a_value(a_reg),
    .b_value(b_reg)
);
