// Loop update sequencer and datapath

module bbp_loop_engine
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    parameter  int unsigned TAG_W      = 4,
    localparam int unsigned NUM_CH     = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W   = $clog2(NUM_CH),
    localparam int unsigned ARG_ADDR_W = CH_IDX_W + 4
) (
    input logic clk,
    input logic rst_n,

    // dump queue
    input  logic                               queue_not_empty,
    output logic                               queue_pop,
    input  dump_t                              queue_dump,
    input  logic  [      TAG_W-1:0]            queue_tag,
    input  logic  [     ROUNDS-1:0][TAG_W-1:0] restore_count,
    input  logic  [     ROUNDS-1:0][TAG_W-1:0] restore_count_now,
    input  logic  [     ROUNDS-1:0]            snapshot,
    input  logic                               block_valid,
    input  logic  [BLOCK_NUM_W-1:0]            block_plus_two,

    // tables and channel command state
    input loop_profile_t [LOOP_PROFILES-1:0]            profile,
    input logic          [    MAX_BANDS-1:0][FCW_W-1:0] fcw_if,
    input logic          [       NUM_CH-1:0][GEN_W-1:0] chan_gen,
    input logic          [       NUM_CH-1:0][      1:0] chan_state,
    input logic          [       NUM_CH-1:0]            chan_pending,
    input logic          [       NUM_CH-1:0][      2:0] chan_op,
    input logic          [       NUM_CH-1:0]            chan_rec_en,
    input logic                                         imm_valid,
    input logic          [       CHAN_W-1:0]            imm_channel,

    // events to the command state
    bbp_loop_event_if.engine events,

    // argument RAM
    output logic                  arg_req,
    output logic [ARG_ADDR_W-1:0] arg_addr,
    input  logic [REG_DATA_W-1:0] arg_rdata,

    // shadow writes
    output logic                 shadow_valid,
    output logic    [CHAN_W-1:0] shadow_channel,
    output shadow_t              shadow_entry,
    input  logic                 shadow_ready,

    // lock updates
    output logic                           lock_valid,
    input  logic                           lock_ready,
    output logic                           lock_clear,
    output logic        [      CHAN_W-1:0] lock_channel,
    output logic        [      TIME_W-1:0] lock_time,
    output logic signed [LOOP_PHASE_W-1:0] lock_phase,
    output logic signed [LOOP_PHASE_W-1:0] lock_dphase,
    output logic                           lock_dphase_valid,
    output logic        [  LOOP_MAG_W-1:0] lock_mag_prompt,
    output logic        [  LOOP_MAG_W-1:0] lock_mag_noise,
    output logic                           lock_late,
    output logic        [             3:0] lock_avg_shift,
    output logic signed [       CN0_W-1:0] lock_cn0_offset,
    output logic        [       CN0_W-1:0] lock_cn0_threshold,
    output logic        [       PLI_W-1:0] lock_pli_threshold,
    output logic        [LOOP_PHASE_W-1:0] lock_slip_threshold,
    output logic        [     EPOCH_W-1:0] lock_epoch,
    output logic        [       OVL_W-1:0] lock_ovl_index,
    output logic                           lock_sign_p,
    output logic                           lock_sign_dp,

    // correlation records
    input  logic                     record_busy,
    output logic                     record_push,
    output logic      [         7:0] record_flags,
    output logic      [  CHAN_W-1:0] record_channel,
    output logic      [ EPOCH_W-1:0] record_epoch,
    output logic      [  TIME_W-1:0] record_time,
    output corr_sum_t [NUM_CORR-1:0] record_sums,
    output logic      [   SEQ_W-1:0] record_entry_seq,
    output logic      [   GEN_W-1:0] record_gen,
    output logic      [   SEQ_W-1:0] record_dump_seq,
    output logic      [         2:0] record_cmd_op,
    output logic      [         1:0] record_cmd_result,
    output logic      [   OVL_W-1:0] record_ovl_index,
    output corr_sum_t                record_cboc,

    // counters and status
    output logic        count_update,
    output logic        count_stale,
    output logic        count_late,
    output logic        cycles_valid,
    output logic [15:0] cycles,
    output logic        idle,
    output logic        irq_loop_late
);

  localparam int unsigned SUM_W = LOOP_MAG_W + 1;

  loop_step_e                         state;
  loop_job_e                          job;
  logic          [        CHAN_W-1:0] channel;
  logic          [      CH_IDX_W-1:0] channel_index;
  logic          [      CH_IDX_W-1:0] imm_index;
  // Hold the whole dump, although its channel copy goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  dump_t                              dump;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [         TAG_W-1:0] tag;
  loop_profile_t                      prof;
  logic                               cmd_serve;
  logic          [               2:0] cmd_op;
  logic                               late;
  logic          [              15:0] cycle_count;

  // Arguments
  logic          [               3:0] arg_index;
  logic                               arg_capture;
  logic          [               3:0] arg_capture_index;
  loop_args_t                         args;
  logic                               index_refused;
  logic                               index_wait;
  logic          [         OVL_W-1:0] index_value;
  logic                               cmd_index;
  logic                               cmd_complete;
  logic          [               1:0] cmd_result;
  logic                               entry_written;
  logic          [         SEQ_W-1:0] entry_seq;
  corr_sum_t                          sum_cboc;

  // CORDIC chain
  logic                               chain_done;
  logic                               prompt_done;
  logic signed   [  LOOP_PHASE_W-1:0] phase_prompt;
  logic          [    LOOP_MAG_W-1:0] mag_prompt;
  logic          [    LOOP_MAG_W-1:0] mag_early;
  logic          [    LOOP_MAG_W-1:0] mag_late;
  logic          [    LOOP_MAG_W-1:0] mag_noise;

  // Filters and code aiding
  logic signed   [  LOOP_PHASE_W-1:0] phase_disc;
  logic signed   [  LOOP_PHASE_W-1:0] freq_disc;
  logic signed   [  LOOP_PHASE_W-1:0] phase_next;
  logic signed   [  LOOP_PHASE_W-1:0] freq_next;
  logic signed   [         FCW_W-1:0] w_next;
  logic signed   [         FCW_W-1:0] rate_next;
  logic signed   [         FCW_W-1:0] fcw;
  logic signed   [         FCW_W-1:0] dll_term;
  logic                               dll_direct;
  logic          [         SUM_W-1:0] dll_den;
  logic          [         SUM_W-1:0] dll_abs;
  logic                               div_done;
  logic          [  LOOP_PHASE_W-1:0] div_quotient_low;
  logic          [   CODE_FRAC_W-1:0] rate_int;
  logic          [    CODE_DIV_W-1:0] rate_r;
  logic          [  CODE_BLOCK_W-1:0] block_int;
  logic          [    CODE_DIV_W-1:0] block_rem;

  // Channel state
  logic          [LOOP_PROFILE_W-1:0] read_profile;
  logic signed   [         FCW_W-1:0] chan_w;
  logic signed   [         FCW_W-1:0] chan_rate;
  logic signed   [  LOOP_PHASE_W-1:0] chan_prev_phase;
  logic                               chan_have_prev;
  logic          [        BAND_W-1:0] chan_band;
  logic          [    CODE_DIV_W-1:0] chan_div;

  logic                               deferred_op;
  logic                               imm_ok;
  logic                               flagged;
  logic                               stale;
  logic                               late_now;
  logic                               late_ahead;
  logic                               start_refused;
  logic                               flagged_dump;

  // Decide job checks
  assign channel_index = CH_IDX_W'(channel);
  assign imm_index = CH_IDX_W'(imm_channel);
  assign imm_ok = imm_valid && chan_pending[imm_index] &&
      ((chan_op[imm_index] == OP_START) ||
       ((chan_op[imm_index] == OP_STOP) && (chan_state[imm_index] == CH_STARTING)));
  assign stale = (dump.gen != chan_gen[channel_index]) || (chan_state[channel_index] == CH_STOPPED);
  assign flagged = dump.flags.overrun || dump.flags.discontinuity || dump.flags.late_code;
  assign deferred_op = chan_pending[channel_index] && ((chan_op[channel_index] == OP_STOP) ||
      (chan_op[channel_index] == OP_RETUNE) || (chan_op[channel_index] == OP_PROFILE) ||
      (chan_op[channel_index] == OP_SECONDARY));
  assign late_now = (restore_count_now[channel[ROUND_W-1:0]] != tag);

  // Judge the offer from registers only. A snapshot of the channel's round in the last cycle stands
  // for a restore that may rise now, so the offer never waits on round in the same cycle.
  assign late_ahead = (restore_count[channel[ROUND_W-1:0]] != tag) ||
      snapshot[channel[ROUND_W-1:0]];

  // A secondary index that names a later boundary leaves its command pending
  assign cmd_index = cmd_serve && (cmd_op == OP_SECONDARY);
  assign cmd_complete = cmd_serve && !(cmd_index && index_wait);
  assign cmd_result = (cmd_index && index_refused) ? RESULT_REFUSED : RESULT_DONE;

  // Sequence jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= E_IDLE;
      job <= JOB_DUMP;
      arg_index <= '0;
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
      unique case (state)
        E_IDLE: begin
          cycle_count <= 16'd1;
          arg_index   <= '0;
          if (imm_ok) begin
            if (chan_op[imm_index] == OP_START) begin
              job   <= JOB_START;
              state <= E_ARG;
            end else begin
              job   <= JOB_STOP;
              state <= E_STOP_WAIT;
            end
          end else if (queue_not_empty) begin
            job   <= JOB_DUMP;
            state <= E_DUMP_WAIT;
          end
        end

        E_ARG: begin
          arg_index <= arg_index + 1'b1;
          if (arg_index == 4'd7) begin
            state <= E_ARG_LAST;
          end
        end

        E_ARG_LAST: state <= E_START_CHECK;

        E_START_CHECK: begin
          if (start_refused) begin
            state <= E_IDLE;
          end else begin
            state <= E_AID0;
          end
        end

        E_STOP_WAIT: state <= E_SHADOW;

        E_DUMP_WAIT: state <= E_STATE_WAIT;

        E_STATE_WAIT: begin
          if (stale) begin
            state <= E_IDLE;
          end else if (flagged) begin
            state <= E_RECORD;
          end else begin
            state <= E_CORDIC_P;
            arg_index <= 4'd1;
          end
        end

        E_CORDIC_P: begin
          if (arg_index != 4'd9) begin
            arg_index <= arg_index + 1'b1;
          end
          if (prompt_done) begin
            state <= E_FILTER0;
          end
        end

        E_FILTER0: state <= E_FILTER1;
        E_FILTER1: state <= E_FILTER2;
        E_FILTER2: state <= E_FILTER3;
        E_FILTER3: state <= E_FILTER4;
        E_FILTER4: state <= E_FILTER5;
        E_FILTER5: state <= E_FILTER6;
        E_FILTER6: state <= E_FILTER7;
        E_FILTER7: state <= E_FILTER8;
        E_FILTER8: state <= E_FILTER9;
        E_FILTER9: state <= E_AID0;
        E_AID0: state <= E_AID1;
        E_AID1: state <= E_AID2;
        E_AID2: state <= E_DIV_CODE;

        E_DIV_CODE: begin
          if (div_done) begin
            state <= (job == JOB_START) ? E_BLOCK0 : E_DLL0;
          end
        end

        E_DLL0: begin
          if (chain_done) begin
            state <= E_DLL1;
          end
        end

        E_DLL1: state <= E_DLL2;

        E_DLL2: begin
          if (dll_direct) begin
            state <= E_DLL3;
          end else begin
            state <= E_DLL_DIV;
          end
        end

        E_DLL_DIV: begin
          if (div_done) begin
            state <= E_DLL3;
          end
        end

        E_DLL3:   state <= E_DLL4;
        E_DLL4:   state <= E_DLL5;
        E_DLL5:   state <= E_DLL6;
        E_DLL6:   state <= E_BLOCK0;
        E_BLOCK0: state <= E_BLOCK1;
        E_BLOCK1: state <= E_BLOCK2;

        E_BLOCK2: begin
          if (div_done) begin
            state <= E_BLOCK3;
          end
        end

        E_BLOCK3: state <= E_SHADOW;

        E_SHADOW: begin
          if ((job == JOB_DUMP) && late_now) begin
            state <= E_COMMIT;
          end else if (shadow_valid && shadow_ready) begin
            state <= E_COMMIT;
          end
        end

        E_COMMIT: begin
          if (job == JOB_STOP) begin
            state <= E_IDLE;
          end else if (job == JOB_DUMP) begin
            state <= E_RECORD;
          end else begin
            state <= E_LOCK;
          end
        end

        E_LOCK: begin
          if (lock_ready) begin
            state <= E_IDLE;
          end
        end

        E_RECORD: begin
          if (!chan_rec_en[channel_index] || !record_busy) begin
            state <= flagged_dump ? E_IDLE : E_LOCK;
          end
        end

        default: state <= E_IDLE;
      endcase
    end
  end

  // Latch the job
  always_ff @(posedge clk) begin
    if (state == E_IDLE) begin
      late <= 1'b0;
      cmd_serve <= 1'b0;
      flagged_dump <= 1'b0;
      if (imm_ok) begin
        channel <= imm_channel;
      end
    end
    // Take the dump in the pop cycle, while the queue still shows it, so that the state RAM is
    // addressed from the channel register and never from the queue RAM.
    if (queue_pop) begin
      dump <= queue_dump;
      tag <= queue_tag;
      channel <= queue_dump.channel;
    end
    if ((state == E_STATE_WAIT) || (state == E_STOP_WAIT)) begin
      prof <= profile[read_profile];
      cmd_serve <= (state == E_STATE_WAIT) && deferred_op;
      flagged_dump <= (state == E_STATE_WAIT) && flagged;
      cmd_op <= chan_op[channel_index];
      late <= 1'b0;
    end
    if ((state == E_SHADOW) && (job == JOB_DUMP)) begin
      late <= late_now;
    end
  end

  // Read arguments
  assign arg_req  = (state == E_ARG) || ((state == E_CORDIC_P) && cmd_serve && (arg_index != 4'd9));
  assign arg_addr = {channel_index, arg_index};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arg_capture <= 1'b0;
      arg_capture_index <= '0;
    end else begin
      arg_capture <= arg_req;
      arg_capture_index <= arg_index;
    end
  end

  // Check the command arguments
  bbp_loop_command u_command (
      .clk              (clk),
      .rst_n            (rst_n),
      .step             (state),
      .arg_capture      (arg_capture),
      .arg_capture_index(arg_capture_index),
      .arg_rdata        (arg_rdata),
      .block_valid      (block_valid),
      .block_plus_two   (block_plus_two),
      .dump_epoch       (dump.epoch),
      .args             (args),
      .start_refused    (start_refused),
      .index_refused    (index_refused),
      .index_wait       (index_wait),
      .index_value      (index_value)
  );

  // Run the CORDIC over P, C, E, L and N
  bbp_loop_disc u_disc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       ((state == E_STATE_WAIT) && !stale && !flagged),
      .sum_prompt  (dump.sums[CORR_P]),
      .sum_early   (dump.sums[CORR_E]),
      .sum_late    (dump.sums[CORR_L]),
      .sum_noise   (dump.sums[CORR_N]),
      .sum_boc61   (dump.sums[CORR_B61]),
      .arctan      (prof.arctan),
      .prompt_pll  (prof.prompt_pll),
      .prompt_cn0  (prof.prompt_cn0),
      .weight_v    (prof.cboc_v),
      .weight_w    (prof.cboc_w),
      .prev_phase  (chan_prev_phase),
      .have_prev   (chan_have_prev),
      .prompt_done (prompt_done),
      .chain_done  (chain_done),
      .phase_prompt(phase_prompt),
      .phase_next  (phase_next),
      .freq_next   (freq_next),
      .mag_prompt  (mag_prompt),
      .mag_early   (mag_early),
      .mag_late    (mag_late),
      .mag_noise   (mag_noise),
      .sum_cboc    (sum_cboc)
  );

  // Filter the carrier and form the DLL term
  bbp_loop_filter u_filter (
      .clk         (clk),
      .step        (state),
      .pll_p       (prof.pll_p),
      .pll_i       (prof.pll_i),
      .pll_a       (prof.pll_a),
      .fll         (prof.fll),
      .dll         (prof.dll),
      .phase_next  (phase_next),
      .freq_next   (freq_next),
      .mag_early   (mag_early),
      .mag_late    (mag_late),
      .phase_disc  (phase_disc),
      .freq_disc   (freq_disc),
      .chan_w      (chan_w),
      .chan_rate   (chan_rate),
      .retune      (cmd_serve && (cmd_op == OP_RETUNE)),
      .arg_fcw     (args.fcw),
      .dll_direct  (dll_direct),
      .dll_abs     (dll_abs),
      .dll_den     (dll_den),
      .div_done    (div_done),
      .div_quotient(div_quotient_low),
      .fcw         (fcw),
      .w_next      (w_next),
      .rate_next   (rate_next),
      .dll_term    (dll_term)
  );

  // Aid the code rate with the carrier
  bbp_loop_aid u_aid (
      .clk             (clk),
      .rst_n           (rst_n),
      .step            (state),
      .band            (chan_band),
      .code_div        (chan_div),
      .fcw_if          (fcw_if),
      .fcw             (fcw),
      .dll_term        (dll_term),
      .dll_abs         (dll_abs),
      .dll_den         (dll_den),
      .div_done        (div_done),
      .div_quotient_low(div_quotient_low),
      .rate_int        (rate_int),
      .rate_rem        (rate_r),
      .block_int       (block_int),
      .block_rem       (block_rem)
  );

  // Keep the channel state and write it back
  bbp_loop_writeback #(
      .NUM_SLICES(NUM_SLICES)
  ) u_writeback (
      .clk            (clk),
      .step           (state),
      .job            (job),
      .imm_ok         (imm_ok),
      .imm_index      (imm_index),
      .channel_index  (channel_index),
      .channel_gen    (chan_gen[channel_index]),
      .late           (late),
      .cmd_serve      (cmd_serve),
      .cmd_op         (cmd_op),
      .cmd_index      (cmd_index),
      .cmd_complete   (cmd_complete),
      .cmd_result     (cmd_result),
      .start_refused  (start_refused),
      .index_refused  (index_refused),
      .index_wait     (index_wait),
      .index_value    (index_value),
      .dump_epoch     (dump.epoch),
      .args           (args),
      .phase_prompt   (phase_prompt),
      .w_next         (w_next),
      .rate_next      (rate_next),
      .fcw            (fcw),
      .rate_int       (rate_int),
      .rate_rem       (rate_r),
      .block_int      (block_int),
      .block_rem      (block_rem),
      .read_profile   (read_profile),
      .chan_w         (chan_w),
      .chan_rate      (chan_rate),
      .chan_prev_phase(chan_prev_phase),
      .chan_have_prev (chan_have_prev),
      .chan_band      (chan_band),
      .chan_div       (chan_div),
      .entry_seq      (entry_seq),
      .shadow_entry   (shadow_entry),
      .events         (events)
  );

  // Offer the shadow entry and pop the queue
  assign shadow_valid = (state == E_SHADOW) && !((job == JOB_DUMP) && late_ahead);
  assign shadow_channel = channel;
  assign queue_pop = (state == E_IDLE) && !imm_ok && queue_not_empty;

  // Hand the update to the lock engine
  assign lock_valid = (state == E_LOCK);
  assign lock_clear = (job == JOB_START);
  assign lock_channel = channel;
  assign lock_time = dump.boundary_time;
  assign lock_phase = phase_disc;
  assign lock_dphase = freq_disc;
  assign lock_dphase_valid = chan_have_prev;
  assign lock_mag_prompt = mag_prompt;
  assign lock_mag_noise = mag_noise;
  assign lock_late = late;
  assign lock_avg_shift = prof.avg_shift;
  assign lock_cn0_offset = prof.cn0_offset;
  assign lock_cn0_threshold = prof.cn0_threshold;
  assign lock_pli_threshold = prof.pli_threshold;
  assign lock_slip_threshold = prof.slip_threshold;
  assign lock_epoch = dump.epoch;
  assign lock_ovl_index = dump.ovl_index;
  assign lock_sign_p = dump.sums[CORR_P].i[ACC_W-1];
  assign lock_sign_dp = dump.sums[CORR_DP].i[ACC_W-1];

  // Offer the correlation record
  assign record_push = chan_rec_en[channel_index] && (state == E_RECORD) && !record_busy;
  assign record_flags = {
    1'b0,
    flagged_dump,
    cmd_complete && !late && !flagged_dump,
    late && !flagged_dump,
    dump.flags.late_code,
    dump.flags.discontinuity,
    dump.flags.overrun,
    dump.flags.start
  };
  assign record_channel = channel;
  assign record_epoch = dump.epoch;
  assign record_time = dump.boundary_time;
  assign record_sums = dump.sums;
  assign entry_written = (job == JOB_DUMP) && !late && !flagged_dump;
  assign record_entry_seq = entry_written ? entry_seq : '0;
  assign record_gen = dump.gen;
  assign record_dump_seq = dump.seq;
  assign record_cmd_op = (cmd_complete && !late && !flagged_dump) ? cmd_op : '0;
  assign record_cmd_result = (cmd_complete && !late && !flagged_dump) ? cmd_result : '0;
  assign record_ovl_index = dump.ovl_index;
  assign record_cboc = flagged_dump ? '0 : sum_cboc;

  // Count and report
  assign count_update = (state == E_COMMIT) && (job == JOB_DUMP);
  assign count_stale = (state == E_STATE_WAIT) && stale;
  assign count_late = (state == E_COMMIT) && (job == JOB_DUMP) && late;
  assign cycles_valid = count_update;
  assign cycles = cycle_count;
  assign idle = (state == E_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_loop_late <= 1'b0;
    end else begin
      irq_loop_late <= count_late;
    end
  end

endmodule
