// Lock results store and queries

module bbp_lock_query
  import bbp_pkg::*;
  import bbp_lock_pkg::*;
#(
    parameter  int unsigned NUM_SLICES = 16,
    localparam int unsigned NUM_CH     = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CH_IDX_W   = $clog2(NUM_CH)
) (
    input logic             clk,
    input logic             rst_n,
          bbp_lockq_if.lock query,

    // results write of the update pipeline
    input logic                      pair_we,
    input logic       [CH_IDX_W-1:0] pair_waddr,
    input lock_pair_t                pair_wdata,
    input logic                      clear,

    // status read of the register bus
    input  logic                            status_read,
    input  logic        [CH_IDX_W-1:0]      status_channel,
    output logic                            query_read,
    output lock_tally_t                     status,
    output logic        [  NUM_CH-1:0]      started,
    output logic        [  NUM_CH-1:0][7:0] reported_slips
);

  localparam int unsigned PAIR_W = $bits(lock_pair_t);

  logic                        pair_re;
  logic         [CH_IDX_W-1:0] pair_raddr;
  logic         [  PAIR_W-1:0] pair_rdata;
  lock_pair_t                  pair;

  // Query stages: take, read, load, select
  logic                        query_take;
  logic                        query_accept;
  logic                        query_load;
  logic                        query_select;
  logic         [CH_IDX_W-1:0] query_channel;
  logic         [  TIME_W-1:0] query_time;
  lock_result_t                newest_q;
  lock_result_t                older_q;
  logic                        started_q;
  logic         [         7:0] answer_slips_q;
  logic                        restarted_q;
  logic                        newest_hit;
  logic                        older_hit;
  logic                        pick_valid;
  lock_state_t                 pick_state;
  logic         [         7:0] pick_slips;

  // Keep the newest and the previous result of every channel
  bbp_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(PAIR_W)
  ) u_results (
      .clk  (clk),
      .we   (pair_we),
      .waddr(pair_waddr),
      .wdata(pair_wdata),
      .wmask('1),
      .re   (pair_re),
      .raddr(pair_raddr),
      .rdata(pair_rdata)
  );

  assign pair = lock_pair_t'(pair_rdata);
  assign status = pair.tally;

  // Pick the newer kept result at or before the latch time
  assign newest_hit = started_q && newest_q.valid && (newest_q.state.boundary_time <= query_time);
  assign older_hit = started_q && older_q.valid && (older_q.state.boundary_time <= query_time);

  always_comb begin
    pick_valid = newest_hit || older_hit;
    pick_state = newest_hit ? newest_q.state : older_q.state;
    pick_slips = newest_hit ? newest_q.slips : older_q.slips;
  end

  // Keep started channels and reported slip counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      reported_slips <= '0;
    end else begin
      if (query_select && pick_valid && !restarted_q) begin
        reported_slips[query_channel] <= pick_slips;
      end
      if (clear) begin
        started[pair_waddr] <= 1'b1;
        reported_slips[pair_waddr] <= '0;
      end
    end
  end

  // Take the query into registers first, ignoring req until the answer has been taken. The
  // channel then reaches the flag multiplexers from a local register rather than from the
  // measurement unit.
  assign query_take = query.req && !query_accept && !query_load && !query_select && !query.ack;
  assign query_read = query_accept;
  assign pair_re = query_read || status_read;
  assign pair_raddr = query_read ? query_channel : status_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_accept <= 1'b0;
    end else begin
      query_accept <= query_take;
    end
  end

  always_ff @(posedge clk) begin
    if (query_take) begin
      query_channel <= CH_IDX_W'(query.channel);
      query_time <= query.time_index;
    end
  end

  // Take the flags in the read cycle beside the read-first RAM read. The answer then rests on the
  // results and flags as they stood before any write of that cycle, whatever lands later.
  always_ff @(posedge clk) begin
    if (query_accept) begin
      started_q <= started[query_channel];
      answer_slips_q <= reported_slips[query_channel];
    end
  end

  // Note a restart of the queried channel in the read or load cycle. Its zero slip count must
  // then survive the answer, while a restart in the select cycle wins by assignment order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
    end else if (query_accept) begin
      restarted_q <= clear && (pair_waddr == query_channel);
    end else if (query_load && clear && (pair_waddr == query_channel)) begin
      restarted_q <= 1'b1;
    end
  end

  // Register the read results straight from the RAM, because its macro output arrives late
  // after placement
  always_ff @(posedge clk) begin
    if (query_load) begin
      newest_q <= pair.tally.newest;
      older_q  <= pair.older;
    end
  end

  // Answer the query
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_load <= 1'b0;
      query_select <= 1'b0;
      query.ack <= 1'b0;
      query.state <= '0;
    end else begin
      query_load <= query_accept;
      query_select <= query_load;
      query.ack <= query_select;
      if (query_select) begin
        query.state <= '0;
        if (pick_valid) begin
          query.state <= pick_state;
          query.state.slip <= (pick_slips != answer_slips_q);
        end
      end
    end
  end

endmodule
