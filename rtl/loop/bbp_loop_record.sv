// Loop correlation record buffer

module bbp_loop_record
  import bbp_pkg::*;
#(
    parameter int unsigned PROD_INDEX = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 push,
    input  logic                  [         7:0] flags,
    input  logic                  [  CHAN_W-1:0] channel,
    input  logic                  [ EPOCH_W-1:0] epoch,
    input  logic                  [  TIME_W-1:0] boundary_time,
    input  corr_sum_t             [NUM_CORR-1:0] sums,
    input  logic                  [   SEQ_W-1:0] entry_seq,
    input  logic                  [   GEN_W-1:0] gen,
    input  logic                  [   SEQ_W-1:0] dump_seq,
    input  logic                  [         2:0] cmd_op,
    input  logic                  [         1:0] cmd_result,
    input  logic                  [   OVL_W-1:0] ovl_index,
    input  corr_sum_t                            cboc,
    output logic                                 busy,
           bbp_record_if.producer                records
);

  localparam int unsigned SUM_BEATS = NUM_CORR / 2;
  localparam int unsigned BEATS = SUM_BEATS + 2;
  localparam int unsigned BEAT_W = $clog2(BEATS);

  logic                     full;
  logic      [  BEAT_W-1:0] beat;
  logic      [         7:0] held_flags;
  logic      [  CHAN_W-1:0] held_channel;
  logic      [ EPOCH_W-1:0] held_epoch;
  logic      [  TIME_W-1:0] held_time;
  corr_sum_t [NUM_CORR-1:0] held_sums;
  logic      [   REC_W-1:0] held_tail;
  logic      [   REC_W-1:0] beat_data;
  logic                     take;

  assign take = full && records.ready[PROD_INDEX];
  assign busy = full;

  // Hold one record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
      beat <= '0;
    end else begin
      if (take) begin
        if (beat == BEAT_W'(BEATS - 1)) begin
          full <= 1'b0;
          beat <= '0;
        end else begin
          beat <= beat + 1'b1;
        end
      end
      if (push && !full) begin
        full <= 1'b1;
        beat <= '0;
      end
    end
  end

  // Capture the record
  always_ff @(posedge clk) begin
    if (push && !full) begin
      held_channel <= channel;
      held_epoch <= epoch;
      held_time <= boundary_time;
      held_sums <= sums;
      held_flags <= flags;
      held_tail <= {
        cboc.q,
        cboc.i,
        21'd0,
        ovl_index,
        2'd0,
        cmd_result,
        1'b0,
        cmd_op,
        dump_seq,
        4'd0,
        gen,
        entry_seq
      };
    end
  end

  // Form the beats
  always_comb begin
    if (beat == '0) begin
      beat_data = {held_time, held_epoch, held_flags, 8'(held_channel), 8'(BEATS), 8'(REC_CORR)};
    end else if (beat == BEAT_W'(BEATS - 1)) begin
      beat_data = held_tail;
    end else begin
      beat_data = {
        held_sums[2*int'(beat)-1].q,
        held_sums[2*int'(beat)-1].i,
        held_sums[2*int'(beat)-2].q,
        held_sums[2*int'(beat)-2].i
      };
    end
  end

  // Offer the beats
  assign records.valid[PROD_INDEX] = full;
  assign records.data[PROD_INDEX]  = beat_data;
  assign records.last[PROD_INDEX]  = full && (beat == BEAT_W'(BEATS - 1));

endmodule
