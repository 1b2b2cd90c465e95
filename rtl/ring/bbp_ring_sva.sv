// Ring and replay checker

module bbp_ring_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    localparam int unsigned WORD_W = $clog2(RING_BLOCK_WORDS + 1),
    localparam int unsigned REPLAY_LATENCY = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         read_returning,
    /* verilator lint_off UNUSEDSIGNAL */
    input ring_word_t [  NUM_BANDS-1:0] ram_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         word_done,
    input logic                         write_pending,
    input logic                         ram_write,
    input logic                         ram_read,
    input logic                         pending_last,
    input logic       [     WORD_W-1:0] words_issued,
    input logic       [BLOCK_NUM_W-1:0] writer_block,
    input logic                         start,
    input logic       [BLOCK_NUM_W-1:0] block,
    input logic                         busy,
    input logic                         valid,
    input logic       [BLOCK_POS_W-1:0] pos,
    input logic                         last
);

  localparam logic [BLOCK_POS_W-1:0] LAST_POS = BLOCK_POS_W'(BLOCK_SAMPLES - 1);

  logic [BLOCK_NUM_W-1:0] replay_block;
  logic [BLOCK_NUM_W-1:0] writer_block_q1;
  logic [BLOCK_NUM_W-1:0] writer_block_q2;
  logic [     WORD_W-1:0] words_written;
  logic                   accepted;
  logic                   marks_agree;

  assign accepted = start && !busy;

  // Track replay and writer progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_block  <= '0;
      words_written <= '0;
    end else begin
      if (accepted) begin
        replay_block <= block;
      end
      if (ram_write) begin
        words_written <= pending_last ? '0 : words_written + 1'b1;
      end
    end
  end

  // Delay the writer's block by the scheduler's registered slot check
  always_ff @(posedge clk) begin
    writer_block_q1 <= writer_block;
    writer_block_q2 <= writer_block_q1;
  end

  // Check the writer
  a_word_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) word_done |-> !write_pending || ram_write)
  else $error("ring: finished word overwrote a pending one");

  // Compare break marks across bands
  always_comb begin
    marks_agree = 1'b1;
    for (int band = 1; band < NUM_BANDS; band++) begin
      if (ram_rdata[band].mark != ram_rdata[0].mark) marks_agree = 1'b0;
    end
  end

  a_marks_agree :
  assert property (@(posedge clk) disable iff (!rst_n) read_returning |-> marks_agree)
  else $error("ring: bands read back different break marks");

  // Check replay requests
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("ring: replay start while busy");

  a_start_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> block < writer_block)
  else $error("ring: replay of a block that is not complete");

  a_start_slot_not_reentered :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted |-> (writer_block_q2 - block) < BLOCK_NUM_W'(RING_BLOCKS))
  else $error("ring: replay of a block whose slot the writer has re-entered");

  a_read_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> ((writer_block - replay_block) < BLOCK_NUM_W'(RING_BLOCKS))
      || (((writer_block - replay_block) == BLOCK_NUM_W'(RING_BLOCKS))
          && (words_written <= words_issued)))
  else $error("ring: replay read a word the writer had overwritten");

  // Check the replay stream
  a_first_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted |-> ##REPLAY_LATENCY (valid && (pos == '0)))
  else $error("ring: first replay sample late or out of place");

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (valid && !last) |=> valid && (pos == $past(
      pos
  ) + 1'b1))
  else $error("ring: replay stream not contiguous");

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> (last == (pos == LAST_POS)))
  else $error("ring: last flag on the wrong sample");

  a_busy_while_streaming :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> busy)
  else $error("ring: sample streamed while not busy");

endmodule

bind bbp_ring_bank bbp_ring_sva #(
    .NUM_BANDS(NUM_BANDS)
) u_ring_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .read_returning(read_returning),
    .ram_rdata     (ram_rdata),
    .word_done     (word_done),
    .write_pending (write_pending),
    .ram_write     (ram_write),
    .ram_read      (ram_read),
    .pending_last  (pending_last),
    .words_issued  (words_issued),
    .writer_block  (writer_block),
    .start         (replay.start),
    .block         (replay.block),
    .busy          (replay.busy),
    .valid         (replay.valid),
    .pos           (replay.pos),
    .last          (replay.last)
);
