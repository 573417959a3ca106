// Energy tests: toggle windows and stall counters

// One chunk's tile and scale loads on a half, with the cycles of their reports
class tmx_chunk_load;
  int job;
  longint issued;
  bit has_a;
  bit has_b;
  bit started;
  int groups;
  int scales;
  longint agrp[$];
  longint bdone;
  longint sdone[$];

  function new(int job_value, longint now);
    job = job_value;
    issued = now;
    bdone = -1;
  endfunction
endclass

// A block's parameter or prior C load
class tmx_block_load;
  int job;
  longint done;
  // Prior C entries reported written, by {ti, tj}
  longint entries[int];

  function new(int job_value);
    job = job_value;
    done = -1;
  endfunction
endclass

// What the bound port monitors saw, in their own cycle counts
class tmx_energy_probe;
  static bit enabled = 1'b0;
  static longint bank_stalls = 0;
  static longint load_stalls = 0;
  static longint unclaimed_stalls = 0;
  static longint two_line_writes = 0;
  static longint pairs = 0;
  static longint pairs_then_read = 0;
  static longint longest_hold = 0;
  static longint double_holds = 0;
  static longint first_double_hold = -1;
  static bit ram_watch = 1'b0;
  static int ram_wrappers = 0;
  static int rams_asleep = 0;
  static longint ram_wakes = 0;
  static longint ram_asleep_accesses = 0;
  static string ram_first_asleep_access = "";
  static longint ram_woken_accessed = 0;
  static longint ram_shortest_wake_lead = -1;
  static bit operand_watch = 1'b0;
  static longint operand_samples = 0;
  static longint zero_operands = 0;
  static string first_zero_operand = "";
  static longint expected_bank[$];
  static longint expected_load_first[$];
  static longint expected_load_last[$];
  static longint actual_bank[$];
  static longint actual_load[$];
  static string notes[$];

  // Monitor clock and the first and last step since the test cleared them
  static longint clock = 0;
  static longint first_step = -1;
  static longint last_step = -1;

  static function void note(string text);
    if (notes.size() < 20) notes.push_back(text);
  endfunction

  static function void add_bank(longint cycle);
    bank_stalls++;
    expected_bank.push_back(cycle);
  endfunction

  static function void add_load(longint first, longint last);
    load_stalls += last - first + 1;
    expected_load_first.push_back(first);
    expected_load_last.push_back(last);
  endfunction
endclass

class tmx_energy_tests extends tmx_load_tests;
  // Toggle windows written by the energy tests, listed for the toggle report
  string toggle_name;
  int toggle_fd;

  function new(tmx_env environment);
    super.new(environment);
    toggle_fd = 0;
    if (!$value$plusargs("TOGGLE=%s", toggle_name)) toggle_name = "";
  endfunction

  task automatic run(string name);
    case (name)
      "stall_counters": test_stall_counters();
      "toggle_zero_skip": test_toggle_zero_skip();
      "toggle_idle": test_toggle_idle();
      "toggle_stall_hold": test_toggle_stall_hold();
      "toggle_sram_sleep": test_toggle_sram_sleep();
      "toggle_held_slices": test_toggle_held_slices();
      "toggle_held_format_change": test_toggle_held_format_change();
      default: super.run(name);
    endcase
  endtask

  // First cycle where the expected and the reported stall cycles differ, with
  // the reported ones shifted back by the offset that agrees longest
  function void first_difference(string cause, bit expected[longint], longint actual[$],
                                 int actual_from);
    longint best_cycle = -1;
    int best_offset = 0;
    bit best_expected = 1'b0;
    for (int offset = 0; offset < 4; offset++) begin
      bit seen[longint];
      longint first = -1;
      bit value = 1'b0;
      for (int i = actual_from; i < actual.size(); i++) seen[actual[i]-offset] = 1'b1;
      foreach (expected[cycle]) if (!seen.exists(cycle)) begin
        first = cycle;
        value = 1'b1;
        break;
      end
      foreach (seen[cycle]) if (!expected.exists(cycle) && (first < 0 || cycle < first)) begin
        first = cycle;
        value = 1'b0;
        break;
      end
      if (first < 0) return;
      if (first > best_cycle) begin
        best_cycle = first;
        best_offset = offset;
        best_expected = value;
      end
    end
    tmx_report::info($sformatf(
                     "%s stall: first difference at monitor cycle %0d, expected %0d, design %0d (design cause %0d cycles late)",
                     cause,
                     best_cycle,
                     best_expected,
                     !best_expected,
                     best_offset
                     ));
  endfunction

  // CNT_STALL_BANK and CNT_STALL_LOAD against the testbench's own count of
  // bank conflicts and load waits at the scratchpad and sequencer ports
  task automatic test_stall_counters();
    longint bank_total = 0;
    longint unclaimed_start;
    memory_mode_from_plusargs();
    tmx_energy_probe::enabled = 1'b1;
    start(8);
    unclaimed_start = tmx_energy_probe::unclaimed_stalls;
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      bit [31:0] bank;
      bit [31:0] load;
      longint bank_seen;
      longint load_seen;
      int bank_from;
      int load_from;
      int actual_bank_from;
      int actual_load_from;
      env.axil.write(REG_CNT_CTRL, 32'h1);
      env.jobs_retired = 0;
      env.cycles(2);
      bank_seen = tmx_energy_probe::bank_stalls;
      load_seen = tmx_energy_probe::load_stalls;
      bank_from = tmx_energy_probe::expected_bank.size();
      load_from = tmx_energy_probe::expected_load_first.size();
      actual_bank_from = tmx_energy_probe::actual_bank.size();
      actual_load_from = tmx_energy_probe::actual_load.size();
      for (int i = 0; i < 3; i++) begin
        if (round % 2 == 0) jobs.push_back(env.random_job());
        else jobs.push_back(env.random_fp_job());
      end
      fp_batch($sformatf("stall round %0d", round), jobs);
      env.cycles(20);
      env.axil.read(REG_CNT_STALL_BANK, bank);
      env.axil.read(REG_CNT_STALL_LOAD, load);
      bank_seen = tmx_energy_probe::bank_stalls - bank_seen;
      load_seen = tmx_energy_probe::load_stalls - load_seen;
      tmx_report::info($sformatf(
                       "stall round %0d: CNT_STALL_BANK %0d, counted %0d; CNT_STALL_LOAD %0d, counted %0d",
                       round,
                       bank,
                       bank_seen,
                       load,
                       load_seen
                       ));
      if (longint'(bank) != bank_seen) begin
        bit expected[longint];
        for (int i = bank_from; i < tmx_energy_probe::expected_bank.size(); i++)
        expected[tmx_energy_probe::expected_bank[i]] = 1'b1;
        tmx_report::error($sformatf("round %0d: CNT_STALL_BANK %0d, testbench counted %0d", round,
                                    bank, bank_seen));
        first_difference("bank", expected, tmx_energy_probe::actual_bank, actual_bank_from);
      end
      if (longint'(load) != load_seen) begin
        bit expected[longint];
        for (int i = load_from; i < tmx_energy_probe::expected_load_first.size(); i++)
        for (
            longint cycle = tmx_energy_probe::expected_load_first[i];
            cycle <= tmx_energy_probe::expected_load_last[i];
            cycle++
        )
        expected[cycle] = 1'b1;
        tmx_report::error($sformatf("round %0d: CNT_STALL_LOAD %0d, testbench counted %0d", round,
                                    load, load_seen));
        first_difference("load", expected, tmx_energy_probe::actual_load, actual_load_from);
      end
      if (load_seen == 0) tmx_report::error("stall counters: no load stall in a round");
      bank_total += bank_seen;
      env.axi.set_mode_random(round + 1);
    end
    foreach (tmx_energy_probe::notes[i])
    tmx_report::error({"stall monitor: ", tmx_energy_probe::notes[i]});
    tmx_report::info($sformatf("stall counters: %0d load stall cycles before a half was loaded",
                               tmx_energy_probe::unclaimed_stalls - unclaimed_start));
    if (tmx_energy_probe::unclaimed_stalls == unclaimed_start)
      tmx_report::error("stall counters: compute never waited for a half to be claimed");
    if (bank_total == 0) tmx_report::error("stall counters: no bank conflict in any round");
  endtask

  // Toggle window files, listed in the manifest for the toggle report
  function void toggle_open();
    if (toggle_name == "") begin
      tmx_report::error("toggle test run without +TOGGLE");
      return;
    end
    toggle_fd = $fopen({toggle_name, ".toggle"}, "w");
  endfunction

  function void toggle_mark();
    tmx_cov_zero();
  endfunction

  function string toggle_save(string window);
    string file = {toggle_name, ".", window, ".tgl"};
    tmx_cov_write(file);
    return file;
  endfunction

  function void toggle_check(string line);
    if (toggle_fd != 0) $fdisplay(toggle_fd, "%s", line);
  endfunction

  function void toggle_close();
    if (toggle_fd != 0) $fclose(toggle_fd);
    toggle_fd = 0;
  endfunction

  // One dense INT8 job of a whole block and chunk
  function tmx_gemm_job zero_skip_job(int seed);
    tmx_gemm_job job;
    void'($urandom(seed));
    job = shaped(env.blk, env.blk, env.chunk_bytes, OUT_INT32);
    job.a_pad = 0;
    job.b_pad = 0;
    job.d_pad = 0;
    job.a_data = DATA_DENSE;
    job.b_data = DATA_DENSE;
    job.b_layout = B_PACKED;
    job.irq = 1'b1;
    return job;
  endfunction

  // A's groups of 32 in a checkerboard of zero and dense, half of them zero
  function void zero_half_groups(tmx_gemm_job job);
    byte unsigned row[];
    for (int unsigned r = 0; r < job.m; r++) begin
      addr_t base = job.a_address + addr_t'(longint'(r) * job.a_stride);
      env.model.image.read_bytes(base, int'(job.k), row);
      for (int unsigned i = 0; i < job.k; i++) if (((i / 32) + r) % 2 == 0) row[i] = 8'h00;
      env.poke(base, row);
    end
  endfunction

  task automatic run_one(tmx_gemm_job job, string label);
    tmx_gemm_job jobs[$];
    jobs.push_back(job);
    env.submit(jobs);
    env.run_and_check(label);
  endtask

  // Lane-array register toggles: half-zero A against the dense job
  task automatic test_toggle_zero_skip();
    tmx_gemm_job job;
    string dense;
    string half;
    env.axi.set_mode_fast();
    start(4);
    toggle_open();
    // A first job leaves the same operand state before both measurements
    for (int pass = 0; pass < 3; pass++) begin
      job = zero_skip_job(77);
      if (pass == 2) begin
        tmx_gemm_job jobs[$];
        jobs.push_back(job);
        env.submit(jobs, 1'b0);
        zero_half_groups(job);
        toggle_mark();
        env.doorbell();
        env.run_and_check("half zero");
        half = toggle_save("half_zero");
      end else begin
        if (pass == 1) toggle_mark();
        run_one(job, (pass == 0) ? "warm-up" : "dense");
        if (pass == 1) dense = toggle_save("dense");
      end
    end
    toggle_check({"ratio zero_skip_lane_register_toggles u_array regs ", half, " ", dense, " 60"});
    toggle_close();
  endtask

  // No toggles in the array and accumulator from 16 cycles after the last retire
  task automatic test_toggle_idle();
    bit [31:0] status;
    string window;
    bit job_done = 1'b0;
    longint irq_seen = -1;
    longint retired = -1;
    longint marked = -1;
    env.axi.set_mode_random(0);
    start(4);
    toggle_open();

    // The job's own checks run on while the window opens
    fork
      begin
        run_one(zero_skip_job(91), "job before idle");
        job_done = 1'b1;
      end
      begin
        forever begin
          @(negedge ctl.clk);
          if (ctl.irq || job_done) break;
        end
        if (ctl.irq) begin
          // RING_HEAD advances a cycle before the interrupt rises, and we take
          // that cycle as the retirement so the window never opens late
          irq_seen = ctl.cycle;
          retired  = irq_seen - 1;
          @(posedge ctl.clk);
          #1;
          while (ctl.cycle < retired + 16) env.cycles(1);
          toggle_mark();
          marked = ctl.cycle;
          env.cycles(2000);
          window = toggle_save("idle");
        end
      end
    join

    tmx_report::info($sformatf(
                     "toggle idle: retirement at cycle %0d (interrupt %0d), window opened at %0d",
                     retired,
                     irq_seen,
                     marked
                     ));
    if (irq_seen < 0) begin
      tmx_report::error("toggle idle: no interrupt from the job, so no idle window");
      toggle_close();
      return;
    end
    if (irq_seen != env.irq_cycle)
      tmx_report::error(
          $sformatf(
          "toggle idle: interrupt seen at %0d, the job's check saw %0d", irq_seen, env.irq_cycle));
    if (marked != retired + 16)
      tmx_report::error($sformatf(
                        "toggle idle: window opened at %0d, %0d cycles after the retirement",
                        marked,
                        marked - retired
                        ));
    env.axil.read(REG_STATUS, status);
    if (status & STATUS_BUSY) tmx_report::error("toggle idle: BUSY set in the idle window");
    toggle_check({"zero idle_toggles u_array,u_acc all ", window, " 2000"});
    toggle_close();
  endtask

  // Stalls leave operand registers holding: same job, fast and stalled memory
  task automatic test_toggle_stall_hold();
    string fast;
    string slow;
    bit [31:0] stalls;
    start(4);
    toggle_open();
    env.axi.set_mode_fast();
    run_one(zero_skip_job(55), "warm-up");
    toggle_mark();
    run_one(zero_skip_job(55), "fast memory");
    fast = toggle_save("fast");
    env.axil.write(REG_CNT_CTRL, 32'h1);
    env.jobs_retired = 0;
    env.axi.set_mode_random(0);
    env.axi.read_latency_min = 100;
    env.axi.read_latency_max = 400;
    env.axi.r_valid_pct = 30;
    toggle_mark();
    tmx_energy_probe::operand_watch = 1'b1;
    run_one(zero_skip_job(55), "stalled memory");
    tmx_energy_probe::operand_watch = 1'b0;
    slow = toggle_save("stalled");
    env.axil.read(REG_CNT_STALL_LOAD, stalls);
    tmx_report::info($sformatf("toggle stall hold: CNT_STALL_LOAD %0d in the stalled run", stalls));
    if (stalls == 0) tmx_report::error("toggle stall hold: the slow run had no load stall");

    // Every operand line of the dense job is nonzero, so a lane register that
    // reads zero was cleared rather than held
    $display("RESULT stall_zeroed_operands = %0d (%0d lane register samples in the stalled run)",
             tmx_energy_probe::zero_operands, tmx_energy_probe::operand_samples);
    if (tmx_energy_probe::operand_samples == 0)
      tmx_report::error("toggle stall hold: no lane operand register was sampled");
    if (tmx_energy_probe::zero_operands != 0)
      tmx_report::error($sformatf("toggle stall hold: %0d samples of a zeroed operand register, the first in %s",
                                  tmx_energy_probe::zero_operands,
                                  tmx_energy_probe::first_zero_operand));
    // Step tags carry the job number and block parity, which differ between the
    // runs, and the valid flags mark the bubbles themselves, so neither is compared
    toggle_check({"equal stall_hold_lane_register_toggles u_array regs ", slow, " ", fast,
                  " tag_reg,valid_reg"});
    toggle_close();
  endtask

  // SRAMs sleep when idle and wake for a job started at once
  task automatic test_toggle_sram_sleep();
    string asleep;
    string awake;
    longint wakes;
    longint accessed;
    env.axi.set_mode_fast();
    start(4);
    // Register accesses leave the SRAMs asleep, so the delay stays long until
    // the checks of the first job are done and the window is open
    env.axil.write(REG_IDLE_DELAY, 16'hFFFF);
    tmx_energy_probe::ram_watch = 1'b1;
    toggle_open();
    run_one(zero_skip_job(33), "before sleep");
    toggle_mark();
    env.axil.write(REG_IDLE_DELAY, 32);
    env.cycles(400);
    asleep = toggle_save("fall_asleep");

    // Asleep when idle
    $display("RESULT sram_asleep_when_idle = %0d of %0d RAM wrappers",
             tmx_energy_probe::rams_asleep, tmx_energy_probe::ram_wrappers);
    if (tmx_energy_probe::ram_wrappers == 0) tmx_report::error("sram sleep: no RAM wrapper watched");
    if (tmx_energy_probe::rams_asleep != tmx_energy_probe::ram_wrappers)
      tmx_report::error($sformatf("sram sleep: %0d of %0d RAM wrappers asleep 400 cycles after the job",
                                  tmx_energy_probe::rams_asleep, tmx_energy_probe::ram_wrappers));

    // Doorbell while asleep, then every wrapper wakes before its first access
    wakes = tmx_energy_probe::ram_wakes;
    accessed = tmx_energy_probe::ram_woken_accessed;
    toggle_mark();
    run_one(zero_skip_job(33), "after wake");
    awake = toggle_save("wake");
    wakes = tmx_energy_probe::ram_wakes - wakes;
    accessed = tmx_energy_probe::ram_woken_accessed - accessed;
    $display("RESULT sram_accesses_asleep = %0d (%0d wrappers woke, %0d accessed after waking, shortest wake to access %0d cycles)",
             tmx_energy_probe::ram_asleep_accesses, wakes, accessed,
             tmx_energy_probe::ram_shortest_wake_lead);
    if (tmx_energy_probe::ram_asleep_accesses != 0)
      tmx_report::error($sformatf("sram sleep: %0d accesses to a sleeping RAM, the first in %s",
                                  tmx_energy_probe::ram_asleep_accesses,
                                  tmx_energy_probe::ram_first_asleep_access));
    if (wakes != tmx_energy_probe::ram_wrappers)
      tmx_report::error($sformatf("sram sleep: %0d of %0d RAM wrappers woke for the job", wakes,
                                  tmx_energy_probe::ram_wrappers));
    if (accessed == 0) tmx_report::error("sram sleep: no RAM was accessed after its wake");
    tmx_energy_probe::ram_watch = 1'b0;
    toggle_check({"rose sram_sleep_entered ram sleep ", asleep});
    toggle_check({"fell sram_woken ram sleep ", awake});
    toggle_close();
  endtask

  // One 16-bit chunk of a whole block
  function tmx_fp_job held_job(tmx_pair_e pair);
    tmx_fp_job job = fp_job(pair, 0, 0, ACC_FP32, env.blk, env.blk, env.chunk_bytes / 2, OUT_FP32);
    job.irq = 1'b1;
    return job;
  endfunction

  // BF16 uses the first multiplier of each quad, so the other three keep what
  // an INT8 job left in them. An FP16 high part has three bits, and the five
  // above them stay still from one FP16 job to the next.
  task automatic test_toggle_held_slices();
    string bf16;
    string fp16;
    env.axi.set_mode_fast();
    start(4);
    toggle_open();
    run_one(zero_skip_job(21), "INT8 before BF16");
    toggle_mark();
    run_one(held_job(PAIR_BF16), "BF16");
    bf16 = toggle_save("bf16");
    run_one(held_job(PAIR_FP16), "FP16 warm-up");
    toggle_mark();
    run_one(held_job(PAIR_FP16), "FP16");
    fp16 = toggle_save("fp16");
    toggle_check({"held bf16_held_slices u_array ", bf16,
                  " a_reg:8:32:4:1,2,3:0-7 b_reg:8:32:4:1,2,3:0-7"});
    toggle_check({"held fp16_held_bits u_array ", fp16, " a_reg:8:32:4:2,3:3-7 b_reg:8:32:4:1,3:3-7"});
    toggle_close();
  endtask

  // The unused bits of an FP16 high part hold what the job before left in
  // them, whatever its format. A design that loads zeros there on the first
  // FP16 step toggles them in the window of the FP16 job, which an FP16 job
  // after FP16 cannot show. A second FP16 job of the same profiles follows
  // each one as a control, so a toggle that data alone causes shows there too.
  function tmx_fp_job typical_fp16();
    tmx_fp_job job = held_job(PAIR_FP16);
    job.a_profile = PROF_TYPICAL;
    job.b_profile = PROF_TYPICAL;
    return job;
  endfunction

  task automatic test_toggle_held_format_change();
    tmx_pair_e earlier[3] = '{PAIR_INT8, PAIR_FP8, PAIR_BF16};
    string changed[3];
    string control[3];
    env.axi.set_mode_fast();
    start(4);
    toggle_open();
    foreach (earlier[i]) begin
      tmx_fp_job job = fp_job(earlier[i], 0, 0, (earlier[i] == PAIR_INT8) ? ACC_INT32 : ACC_FP32, env.blk,
                              env.blk, env.chunk_bytes / 2, OUT_FP32);
      job.irq = 1'b1;
      run_one(job, {earlier[i].name(), " before FP16"});
      toggle_mark();
      run_one(typical_fp16(), {"FP16 after ", earlier[i].name()});
      changed[i] = toggle_save($sformatf("fp16_after_%0d", i));
      toggle_mark();
      run_one(typical_fp16(), {"FP16 control after ", earlier[i].name()});
      control[i] = toggle_save($sformatf("fp16_control_%0d", i));
    end
    foreach (earlier[i]) begin
      toggle_check({"held fp16_held_bits_after_", earlier[i].name(), " u_array ", changed[i],
                    " a_reg:8:32:4:2,3:3-7 b_reg:8:32:4:1,3:3-7"});
      toggle_check({"held fp16_held_bits_control_", earlier[i].name(), " u_array ", control[i],
                    " a_reg:8:32:4:2,3:3-7 b_reg:8:32:4:1,3:3-7"});
    end
    toggle_close();
  endtask
endclass
