// dr_rx_path in automatic gain control on a NumPy stimulus, recording ADC, rx_atten and beats
module tb_rx_numpy_agc;
  import dr_pkg::*;

  localparam dr_cfg_t CFG = DR_CFG_DEFAULT;
  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned START_CYCLE = 16;
  localparam int unsigned DRAIN_CYCLES = 1200;
  localparam int unsigned PACING_CYCLES = 12000;

  // The stimulus holds the ADC input at 0 dB in units of 1/16 code, so that
  // its own rounding stays well under the ADC's
  localparam int unsigned STIMULUS_SCALE = 16;

  // Side bits of a stimulus row
  localparam int unsigned SIDE_WINDOW = 0;
  localparam int unsigned SIDE_FRAME_START = 1;

  `include "tb_agc_setting.svh"

  // Gain control timing, drawn per run. The quiet run of N blocks must fit
  // in one receive window, or TDD releases would skip closes.
  class agc_settings extends agc_setting_base;
    int unsigned quiet_limit;

    constraint c_block {block_log2 inside {[8 : 10]};}
    constraint c_latency {analog_latency inside {[1 : 60]};}
    constraint c_steps {
      attack_step inside {[2 : 6]};
      release_step inside {[4 : 8]};
    }
    constraint c_quiet {
      quiet_blocks inside {[1 : 8]};
      block_log2 == 8 -> 32'(quiet_blocks) * 128 <= quiet_limit;
      block_log2 == 9 -> 32'(quiet_blocks) * 256 <= quiet_limit;
      block_log2 == 10 -> 32'(quiet_blocks) * 512 <= quiet_limit;
    }
  endclass

  // Consumer pacing of one carrier, drawn again every PACING_CYCLES. Every
  // mode keeps up with a 122.88 MS/s carrier on average, and a stall is
  // followed by as many ready cycles, so the nine-sample queue never fills.
  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTY
  } ready_mode_e;

  class ready_pacing;
    rand ready_mode_e mode;
    rand int unsigned ready_percent;
    rand int unsigned stall_per_mille;
    rand int unsigned stall_max;
    int unsigned      stall_left;
    int unsigned      recover_left;

    constraint c_pace {
      ready_percent inside {[70 : 100]};
      stall_per_mille inside {[2 : 40]};
      stall_max inside {[1 : 18]};
    }

    // A stall left over from the previous draw ends at a steady draw
    function void post_randomize();
      if (mode == READY_ALWAYS) begin
        stall_left   = 0;
        recover_left = 0;
      end
    endfunction

    function bit next();
      if (stall_left > 0) begin
        stall_left--;
        if (stall_left == 0) recover_left = stall_max;
        return 1'b0;
      end
      if (recover_left > 0) begin
        recover_left--;
        return 1'b1;
      end
      case (mode)
        READY_RANDOM: return $urandom_range(99) < ready_percent;
        READY_BURSTY: begin
          if ($urandom_range(999) < stall_per_mille) begin
            stall_left = $urandom_range(stall_max, 1) - 1;
            if (stall_left == 0) recover_left = stall_max;
            return 1'b0;
          end
          return 1'b1;
        end
        default: return 1'b1;
      endcase
    endfunction
  endclass

  typedef struct {
    longint         cycle;
    bit continuous;
    longint         high_threshold;
    longint         low_threshold;
  } commit_t;

  `include "tb_rx_numpy.svh"

  // Coverage of the run
  covergroup cg_run with function sample (
      bit window, bit overrange, bit attack, bit release_step, bit continuous
  );
    cp_overrange: coverpoint overrange;
    cp_window: coverpoint window;
    x_overrange_window: cross cp_overrange, cp_window;
    cp_attack: coverpoint attack;
    cp_release: coverpoint release_step;
    cp_continuous: coverpoint continuous;
    x_release_mode: cross cp_release, cp_continuous;
  endgroup

  covergroup cg_stream with function sample (int mode, bit valid, bit ready);
    cp_mode: coverpoint mode {
      bins steady = {READY_ALWAYS};
      bins random_ready = {READY_RANDOM};
      bins bursty = {READY_BURSTY};
    }
    cp_valid: coverpoint valid;
    cp_ready: coverpoint ready;
    x_handshake: cross cp_mode, cp_valid, cp_ready;
  endgroup

  cg_run      run_cov = new();
  cg_stream   stream_cov = new();

  // Commits, timing and side bits of the stimulus
  commit_t commits[$];
  byte     sides  [$];
  int      quiet_limit;

  function automatic bit read_setting(int fd, string word);
    if (word == "timing") begin
      int guard_tx_rx;
      int guard_rx_tx;
      int offset;
      void'($fscanf(fd, "%d %d %d", guard_tx_rx, guard_rx_tx, offset));
      loaded.timing.guard_tx_rx = DR_RX_GUARD_W'(guard_tx_rx);
      loaded.timing.guard_rx_tx = DR_RX_GUARD_W'(guard_rx_tx);
      loaded.timing.offset = DR_RX_OFFSET_W'(offset);
    end else if (word == "quiet_limit") begin
      void'($fscanf(fd, "%d", quiet_limit));
    end else if (word == "commit") begin
      commit_t entry;
      int continuous;
      void'($fscanf(
          fd, "%d %d %d %d", entry.cycle, continuous, entry.high_threshold, entry.low_threshold
      ));
      entry.continuous = 1'(continuous);
      commits.push_back(entry);
    end else begin
      return 0;
    end
    return 1;
  endfunction

  function automatic bit read_row(int fd);
    int row[4];
    int side_bits;
    if ($fscanf(fd, "%d %d %d %d %d", row[0], row[1], row[2], row[3], side_bits) != 5) return 0;
    samples.push_back(row);
    sides.push_back(8'(side_bits));
    return 1;
  endfunction

  function automatic bit stimulus_complete();
    return commits.size() > 0 && commits[0].cycle == 0;
  endfunction

  initial begin
    agc_settings        settings;
    ready_pacing        pacing          [CARRIERS];
    string              output_path;
    int                 out_cycles;
    int                 out_beats;
    int                 out_run;
    int unsigned        seed;
    int unsigned        latency;
    longint             stalls          [CARRIERS];
    longint             protocol_errors;
    longint             segments;
    bit                 held_valid      [CARRIERS];
    logic        [31:0] held_data       [CARRIERS];
    logic        [ 1:0] held_user       [CARRIERS];
    bit                 continuous_now;
    bit                 failed;

    failed = 0;
    read_plusargs("folder", output_path);
    out_cycles = $fopen({output_path, "/cycles.txt"}, "w");
    out_beats = $fopen({output_path, "/beats.txt"}, "w");
    out_run = $fopen({output_path, "/run.txt"}, "w");
    if (out_cycles == 0 || out_beats == 0 || out_run == 0) begin
      $display("cannot write to %s", output_path);
      $display("FAIL");
      $finish;
    end

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    settings = new();
    void'(settings.srandom(seed));
    settings.quiet_limit = quiet_limit;
    if (!settings.randomize()) begin
      $display("AGC settings did not randomize");
      $display("FAIL");
      $finish;
    end
    loaded.agc = settings.value();
    latency = settings.analog_latency;
    $fdisplay(out_run, "agc %0d %0d %0d %0d %0d", settings.block_log2, settings.analog_latency,
              settings.attack_step, settings.release_step, settings.quiet_blocks);
    $fdisplay(out_run, "start %0d", START_CYCLE);
    foreach (commits[n])
    $fdisplay(
        out_run,
        "commit %0d %0d %0d %0d",
        commits[n].cycle,
        commits[n].continuous,
        commits[n].high_threshold,
        commits[n].low_threshold
    );
    $display("blocks of 2^%0d, analog latency %0d, attack %0d, release %0d after %0d quiet blocks",
             settings.block_log2, settings.analog_latency, settings.attack_step,
             settings.release_step, settings.quiet_blocks);

    set_atten_gain(STIMULUS_SCALE);
    foreach (pacing[c]) begin
      pacing[c] = new();
      void'(pacing[c].srandom(seed * 4 + c));
    end

    foreach (stalls[c]) begin
      stalls[c] = 0;
      held_valid[c] = 0;
    end
    protocol_errors = 0;
    segments = 0;
    continuous_now = 0;
    reset_path('0);

    // Inputs change and outputs are sampled at the falling edge. Cycle
    // -START_CYCLE is the first with rst_n high.
    for (longint k = -longint'(START_CYCLE); k < cycles + longint'(DRAIN_CYCLES); k++) begin
      int unsigned code;
      int adc_values[4];
      bit switching;
      byte side_bits;
      if (k > -longint'(START_CYCLE)) @(negedge clk);

      // Pacing segments, every other one with backpressure for sure
      if (k >= 0 && k % PACING_CYCLES == 0) begin
        foreach (pacing[c]) begin
          if (segments % 2 == 0) begin
            if (!pacing[c].randomize() with {mode != READY_ALWAYS;}) failed = 1;
          end else if (!pacing[c].randomize()) begin
            failed = 1;
          end
        end
        segments++;
      end

      // Settings at their switch point
      switching = commits.size() > 0 && commits[0].cycle == k;
      if (switching) begin
        loaded.timing.continuous = commits[0].continuous;
        loaded.agc.high_threshold = DR_POWER_W'(commits[0].high_threshold);
        loaded.agc.low_threshold = DR_POWER_W'(commits[0].low_threshold);
        continuous_now = commits[0].continuous;
        void'(commits.pop_front());
      end
      cfg = loaded;
      rx_switch = switching;
      side_bits = (k >= 0 && k < cycles) ? sides[k] : 8'd0;
      side.window = side_bits[SIDE_WINDOW];
      side.frame_start = side_bits[SIDE_FRAME_START];
      if (switching) side.epoch = !side.epoch;
      if (switching && !side.frame_start) begin
        $display("commit at cycle %0d without a frame start", k);
        failed = 1;
      end

      // ADC pair of this cycle
      code = atten_code(latency);
      drive_adc(k, code);
      foreach (pacing[c]) m_axis_tready[c] = (k >= 0) ? pacing[c].next() : 1'b1;

      // Outputs of this cycle
      record_atten();
      for (int lane = 0; lane < DR_LANES; lane++) begin
        adc_values[2*lane]   = int'($signed(adc_data[lane].i));
        adc_values[2*lane+1] = int'($signed(adc_data[lane].q));
      end
      $fdisplay(out_cycles, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", k,
                adc_values[0], adc_values[1], adc_values[2], adc_values[3], adc_overrange,
                side.window, side.frame_start, rx_atten, events.attack, events.release_step,
                events.overload, status.overload);
      run_cov.sample(side.window, adc_overrange, events.attack, events.release_step,
                     continuous_now);
      for (int c = 0; c < CARRIERS; c++) begin
        stream_cov.sample(pacing[c].mode, m_axis_tvalid[c], m_axis_tready[c]);

        // A presented beat stays, unchanged, until it is taken
        if (held_valid[c] && (!m_axis_tvalid[c] || m_axis_tdata[c] !== held_data[c] ||
                              m_axis_tuser[c] !== held_user[c])) begin
          protocol_errors++;
          if (protocol_errors <= 10)
            $display("cycle %0d: carrier %0d withdrew or changed a beat", k, c);
        end
        held_valid[c] = m_axis_tvalid[c] && !m_axis_tready[c];
        held_data[c]  = m_axis_tdata[c];
        held_user[c]  = m_axis_tuser[c];

        if (m_axis_tvalid[c] && !m_axis_tready[c]) stalls[c]++;
      end
      take_outputs(k, out_beats, "");
    end

    $fdisplay(out_run, "stalls %0d %0d %0d %0d", stalls[0], stalls[1], stalls[2], stalls[3]);
    $fdisplay(out_run, "drops %0d", drops);
    $fdisplay(out_run, "saturations %0d", saturations);
    $fclose(out_cycles);
    $fclose(out_beats);
    $fclose(out_run);

    $display("beats %0d %0d %0d %0d, stalled cycles %0d %0d %0d %0d, drops %0d, saturations %0d",
             beats[0], beats[1], beats[2], beats[3], stalls[0], stalls[1], stalls[2], stalls[3],
             drops, saturations);
    if (drops != 0 || saturations != 0 || protocol_errors != 0) failed = 1;
    foreach (beats[c])
    if (loaded.ddc.carrier[c].enable && (beats[c] == 0 || stalls[c] == 0)) failed = 1;
    if (failed) $display("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
