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

  logic                       pair_re;
  logic        [CH_IDX_W-1:0] pair_raddr;
  logic        [  PAIR_W-1:0] pair_rdata;
  lock_pair_t                 pair;

  logic                       query_compare;
  logic        [CH_IDX_W-1:0] query_channel;
  logic                       query_accept;
  logic                       query_pick_valid;
  lock_state_t                query_pick;
  logic        [         7:0] query_pick_slips;
  logic        [  TIME_W-1:0] query_time;
  logic        [         7:0] answer_slips;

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

  assign pair   = lock_pair_t'(pair_rdata);
  assign status = pair.tally;

  // Pick the newest result at or before the latch time
  always_comb begin
    query_pick_valid = 1'b0;
    query_pick = pair.older.state;
    query_pick_slips = pair.older.slips;
    if (started[query_channel]) begin
      if (pair.tally.newest.valid && (pair.tally.newest.state.boundary_time <= query_time)) begin
        query_pick_valid = 1'b1;
        query_pick = pair.tally.newest.state;
        query_pick_slips = pair.tally.newest.slips;
      end else if (pair.older.valid && (pair.older.state.boundary_time <= query_time)) begin
        query_pick_valid = 1'b1;
      end
    end
  end

  // Keep started channels and reported slip counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      reported_slips <= '0;
    end else begin
      if (query_compare && query_pick_valid) begin
        reported_slips[query_channel] <= query_pick_slips;
      end
      if (clear) begin
        started[pair_waddr] <= 1'b1;
        reported_slips[pair_waddr] <= '0;
      end
    end
  end

  // Answer queries, ignoring req until the answer has been taken
  assign query_accept = query.req && !query_compare && !query.ack;
  assign query_read = query_accept;
  assign pair_re = query_read || status_read;
  assign pair_raddr = query_read ? CH_IDX_W'(query.channel) : status_channel;
  assign answer_slips = reported_slips[query_channel];

  always_ff @(posedge clk) begin
    if (query_accept) begin
      query_channel <= CH_IDX_W'(query.channel);
      query_time <= query.time_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_compare <= 1'b0;
      query.ack <= 1'b0;
      query.state <= '0;
    end else begin
      query_compare <= query_accept;
      query.ack <= query_compare;
      if (query_compare) begin
        query.state <= '0;
        if (query_pick_valid) begin
          query.state <= query_pick;
          query.state.slip <= (query_pick_slips != answer_slips);
        end
      end
    end
  end

endmodule
