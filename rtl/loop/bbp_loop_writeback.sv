// Loop state and write-back

module bbp_loop_writeback
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    localparam int unsigned NUM_CH     = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W   = $clog2(NUM_CH)
) (
    input logic       clk,
    input loop_step_e step,
    input loop_job_e  job,

    // state reads
    input logic                imm_ok,
    input logic [CH_IDX_W-1:0] imm_index,
    input logic [CH_IDX_W-1:0] channel_index,
    input logic [   GEN_W-1:0] channel_gen,
    input logic                late,

    // command being served
    input logic               cmd_serve,
    input logic [        2:0] cmd_op,
    input logic               cmd_index,
    input logic               cmd_complete,
    input logic [        1:0] cmd_result,
    input logic               start_refused,
    input logic               index_refused,
    input logic               index_wait,
    input logic [  OVL_W-1:0] index_value,
    input logic [EPOCH_W-1:0] dump_epoch,

    // command arguments
    input loop_args_t args,

    // loop results
    input logic signed [LOOP_PHASE_W-1:0] phase_prompt,
    input logic signed [       FCW_W-1:0] w_next,
    input logic signed [       FCW_W-1:0] rate_next,
    input logic signed [       FCW_W-1:0] fcw,
    input logic        [ CODE_FRAC_W-1:0] rate_int,
    input logic        [  CODE_DIV_W-1:0] rate_rem,
    input logic        [CODE_BLOCK_W-1:0] block_int,
    input logic        [  CODE_DIV_W-1:0] block_rem,

    // channel state of the job
    output logic        [LOOP_PROFILE_W-1:0] read_profile,
    output logic signed [         FCW_W-1:0] chan_w,
    output logic signed [         FCW_W-1:0] chan_rate,
    output logic signed [  LOOP_PHASE_W-1:0] chan_prev_phase,
    output logic                             chan_have_prev,
    output logic        [        BAND_W-1:0] chan_band,
    output logic        [    CODE_DIV_W-1:0] chan_div,
    output logic        [         SEQ_W-1:0] entry_seq,

    // shadow entry
    output shadow_t shadow_entry,

    // events to the command state
    bbp_loop_event_if.engine events
);

  typedef struct packed {
    logic signed [FCW_W-1:0]        rate;
    logic signed [FCW_W-1:0]        w;
    logic signed [LOOP_PHASE_W-1:0] prev_phase;
    logic                           have_prev;
    logic [SEQ_W-1:0]               seq;
    logic [LOOP_PROFILE_W-1:0]      profile;
    logic [BAND_W-1:0]              band;
    logic [CODE_DIV_W-1:0]          div;
  } loop_state_t;

  localparam int unsigned STATE_W = $bits(loop_state_t);

  loop_state_t                chan_loop;
  logic                       ram_en;
  logic                       ram_we;
  logic        [CH_IDX_W-1:0] ram_addr;
  loop_state_t                ram_wdata;
  logic        [ STATE_W-1:0] ram_rdata;
  loop_state_t                ram_state;
  logic                       commit;
  logic                       retune;

  assign commit = (step == E_COMMIT) && !late;
  assign retune = cmd_serve && (cmd_op == OP_RETUNE);

  // Latch the channel state
  always_ff @(posedge clk) begin
    if ((step == E_STATE_WAIT) || (step == E_STOP_WAIT)) begin
      chan_loop <= ram_state;
    end
    if (step == E_START_CHECK) begin
      chan_loop.band <= args.band;
      chan_loop.div  <= args.div;
    end
  end

  assign read_profile = ram_state.profile;
  assign chan_w = chan_loop.w;
  assign chan_rate = chan_loop.rate;
  assign chan_prev_phase = chan_loop.prev_phase;
  assign chan_have_prev = chan_loop.have_prev;
  assign chan_band = chan_loop.band;
  assign chan_div = chan_loop.div;
  assign entry_seq = chan_loop.seq + 1'b1;

  // Form the shadow entry
  always_comb begin
    shadow_entry = '0;
    shadow_entry.gen = channel_gen;
    shadow_entry.seq = entry_seq;
    if ((job == JOB_STOP) || (cmd_serve && (cmd_op == OP_STOP))) begin
      shadow_entry.kind = SH_STOP;
    end else begin
      shadow_entry.kind = SH_UPDATE;
      shadow_entry.carr_fcw = fcw;
      shadow_entry.code_rate_int = rate_int;
      shadow_entry.code_rate_rem = rate_rem;
      shadow_entry.code_block_int = block_int;
      shadow_entry.code_block_rem = block_rem;
      if (cmd_index && !index_wait && !index_refused) begin
        shadow_entry.ovl_set   = 1'b1;
        shadow_entry.ovl_index = index_value;
      end
    end
    if (job == JOB_START) begin
      shadow_entry.kind = SH_START;
      shadow_entry.gen = channel_gen + 1'b1;
      shadow_entry.seq = '0;
      shadow_entry.start_block = args.start_block;
      shadow_entry.code_chip = args.chip;
      shadow_entry.code_frac = args.frac;
      shadow_entry.ovl_index = args.ovl;
    end
  end

  // Read and write the loop state
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = channel_index;
    ram_wdata = chan_loop;
    ram_wdata.seq = entry_seq;
    if ((step == E_IDLE) && imm_ok) begin
      ram_en   = 1'b1;
      ram_addr = imm_index;
    end else if (step == E_DUMP_WAIT) begin
      ram_en = 1'b1;
    end else if (commit) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      if (job == JOB_START) begin
        ram_wdata.w = args.fcw;
        ram_wdata.rate = '0;
        ram_wdata.prev_phase = '0;
        ram_wdata.have_prev = 1'b0;
        ram_wdata.seq = '0;
        ram_wdata.profile = args.profile;
        ram_wdata.band = args.band;
        ram_wdata.div = args.div;
      end else if (job == JOB_DUMP) begin
        ram_wdata.w = w_next;
        ram_wdata.rate = rate_next;
        ram_wdata.prev_phase = phase_prompt;
        ram_wdata.have_prev = !retune;
        if (cmd_serve && (cmd_op == OP_PROFILE)) begin
          ram_wdata.profile = args.profile;
        end
      end
    end
  end

  bbp_ram_sp #(
      .DEPTH(NUM_CH),
      .WIDTH(STATE_W)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ram_state = loop_state_t'(ram_rdata);

  // Report command events
  always_comb begin
    events.valid = 1'b0;
    events.channel = channel_index;
    events.state_we = 1'b0;
    events.state = CH_RUNNING;
    events.gen_inc = 1'b0;
    events.complete = 1'b0;
    events.result = RESULT_DONE;
    events.entry = 1'b0;
    events.by_update = 1'b0;
    events.seq = shadow_entry.seq;
    events.epoch = '0;
    if ((step == E_START_CHECK) && start_refused) begin
      events.valid = 1'b1;
      events.complete = 1'b1;
      events.result = RESULT_REFUSED;
    end else if (commit) begin
      events.valid = 1'b1;
      events.state_we = 1'b1;
      events.entry = 1'b1;
      unique case (job)
        JOB_START: begin
          events.state = CH_STARTING;
          events.gen_inc = 1'b1;
          events.complete = 1'b1;
        end
        JOB_STOP: begin
          events.state = CH_STOPPED;
          events.complete = 1'b1;
        end
        default: begin
          events.complete = cmd_complete;
          events.result = cmd_result;
          events.by_update = 1'b1;
          events.epoch = dump_epoch;
          if (cmd_serve && (cmd_op == OP_STOP)) begin
            events.state = CH_STOPPED;
          end
        end
      endcase
    end
  end

endmodule
