// Scheduler registers and counters

module bbp_sched_regs
  import bbp_pkg::*;
#(
    parameter  int unsigned NUM_BANDS    = 3,
    parameter  int unsigned NUM_SLICES   = 16,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CH_PER_SLICE,
    localparam int unsigned CHAN_ADDR_W  = $clog2(NUM_CHANNELS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           bbp_regbus_if.unit                       regs,
    input  logic                                    busy,
    input  logic                                    snapshot,
    input  logic                                    round_begin,
    input  logic                                    round_done,
    input  logic                                    coasted_block_done,
    input  logic                                    overrun_event,
    input  logic                                    start_late_event,
    input  logic                 [     ROUND_W-1:0] round_index,
    input  logic                 [ BLOCK_NUM_W-1:0] block,
    input  logic                                    replay_valid,
    input  logic                 [NUM_CHANNELS-1:0] running,
    input  logic                 [NUM_CHANNELS-1:0] start_wait,
    input  logic                 [NUM_CHANNELS-1:0] stop_wait,
    input  logic                 [NUM_CHANNELS-1:0] start_late,
    output logic                                    enable,
    output rep_profile_t         [REP_PROFILES-1:0] profile_table,
    output logic                                    start_late_clear,
    output logic                 [      CHAN_W-1:0] start_late_channel,
           bbp_sched_cfg_if.regs                    cfg
);

  localparam int unsigned OVERHEAD_W = 16;
  localparam int unsigned COUNT_W = 64;

  // Region registers
  localparam logic [11:0] OFS_CTRL = 12'h000;
  localparam logic [11:0] OFS_STATUS = 12'h004;
  localparam logic [11:0] OFS_BLOCK = 12'h008;
  localparam logic [11:0] OFS_BUILD = 12'h00C;
  localparam logic [11:0] OFS_OVERHEAD_LO = 12'h010;
  localparam logic [11:0] OFS_OVERHEAD_HI = 12'h014;
  localparam logic [11:0] OFS_IDLE_LO = 12'h018;
  localparam logic [11:0] OFS_IDLE_HI = 12'h01C;
  localparam logic [11:0] OFS_ROUNDS = 12'h020;
  localparam logic [11:0] OFS_OVERRUN_ROUNDS = 12'h024;
  localparam logic [11:0] OFS_COASTED_BLOCKS = 12'h028;
  localparam logic [11:0] OFS_MAX_OVERHEAD = 12'h02C;
  localparam logic [4:0] OFS_PROFILE_PAGE = 5'b00010;

  // Channel page registers
  localparam logic [7:0] OFS_CHAN_STATE = 8'h10;

  logic                     overrun_sticky;
  logic                     start_late_sticky;
  logic                     clear_counters;
  logic                     round_done_q;

  // Channel state widened for register reads
  logic [ MAX_CHANNELS-1:0] running_all;
  logic [ MAX_CHANNELS-1:0] start_wait_all;
  logic [ MAX_CHANNELS-1:0] stop_wait_all;
  logic [ MAX_CHANNELS-1:0] start_late_all;

  // Register bus
  logic                     sched_hit;
  logic                     page_hit;
  logic [       CHAN_W-1:0] page_channel;
  logic [              7:0] page_offset;
  logic [             11:0] region_offset;
  logic                     full_strobe;
  logic                     cfg_hit;
  logic                     state_hit;
  logic                     profile_hit;
  logic [REP_PROFILE_W-1:0] profile_index;
  logic                     cfg_pending;
  logic                     cfg_read_q;
  logic                     state_read_q;
  logic [       CHAN_W-1:0] state_channel_q;
  logic                     ack_q;
  logic                     err_q;
  logic [   REG_DATA_W-1:0] rdata_q;
  logic [             31:0] count_high_snapshot;

  // Counters
  logic [      COUNT_W-1:0] overhead_count;
  logic [      COUNT_W-1:0] idle_count;
  logic [             31:0] round_count;
  logic [             31:0] overrun_count;
  logic [             31:0] coasted_count;
  logic [   OVERHEAD_W-1:0] round_overhead;
  logic [   OVERHEAD_W-1:0] max_overhead;

  // Count overhead, idle time and events
  always_ff @(posedge clk) begin
    if (!rst_n || clear_counters) begin
      overhead_count <= '0;
      idle_count <= '0;
      round_count <= '0;
      overrun_count <= '0;
      coasted_count <= '0;
    end else begin
      if (busy && !replay_valid) begin
        overhead_count <= overhead_count + 1'b1;
      end
      if (!busy && enable) begin
        idle_count <= idle_count + 1'b1;
      end
      if (round_done) begin
        round_count <= round_count + 1'b1;
      end
      if (overrun_event) begin
        overrun_count <= overrun_count + 1'b1;
      end
      if (coasted_block_done) begin
        coasted_count <= coasted_count + 1'b1;
      end
    end
  end

  // Track the overhead of each round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_done_q   <= 1'b0;
      round_overhead <= '0;
      max_overhead   <= '0;
    end else begin
      round_done_q <= round_done;
      if (round_begin) begin
        round_overhead <= OVERHEAD_W'(1);
      end else if (busy && !replay_valid && !(&round_overhead)) begin
        round_overhead <= round_overhead + 1'b1;
      end

      if (clear_counters || (regs.req && regs.we && full_strobe && sched_hit &&
                             (region_offset == OFS_MAX_OVERHEAD))) begin
        max_overhead <= '0;
      end else if (round_done_q && (round_overhead > max_overhead)) begin
        max_overhead <= round_overhead;
      end
    end
  end

  // Decode register requests
  assign region_offset = regs.addr[11:0];
  assign page_channel = regs.addr[CHAN_W+8:9];
  assign page_offset = regs.addr[7:0];
  assign full_strobe = (regs.wstrb == 4'hF);
  assign sched_hit = (regs.addr[REG_ADDR_W-1:12] == REG_SCHED_BASE[REG_ADDR_W-1:12]);
  assign page_hit = (regs.addr[REG_ADDR_W-1:16] == REG_CHAN_BASE[REG_ADDR_W-1:16]) &&
      !regs.addr[8] && ({1'b0, page_channel} < (CHAN_W + 1)'(NUM_CHANNELS));
  assign cfg_hit = page_hit && (page_offset[7:4] == 4'h0);
  assign state_hit = page_hit && (page_offset == OFS_CHAN_STATE);
  assign profile_hit = sched_hit && (region_offset[11:7] == OFS_PROFILE_PAGE);
  assign profile_index = region_offset[6:4];

  assign clear_counters = regs.req && regs.we && full_strobe && sched_hit &&
      (region_offset == OFS_CTRL) && regs.wdata[1];

  // Clear a channel's start-late bit
  assign start_late_clear = regs.req && regs.we && state_hit && full_strobe && regs.wdata[3];
  assign start_late_channel = page_channel;

  // Apply control and profile writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      overrun_sticky <= 1'b0;
      start_late_sticky <= 1'b0;
      profile_table <= '0;
    end else begin
      if (regs.req && regs.we && full_strobe && sched_hit) begin
        if (region_offset == OFS_CTRL) begin
          enable <= regs.wdata[0];
        end
        if (profile_hit) begin
          unique case (region_offset[3:2])
            2'd0: begin
              profile_table[profile_index].early_late.mode <= subcarrier_e'(regs.wdata[2:0]);
              profile_table[profile_index].early_late.boc61_neg <= regs.wdata[3];
              profile_table[profile_index].prompt.mode <= subcarrier_e'(regs.wdata[10:8]);
              profile_table[profile_index].prompt.boc61_neg <= regs.wdata[11];
              profile_table[profile_index].data.mode <= subcarrier_e'(regs.wdata[18:16]);
              profile_table[profile_index].data.boc61_neg <= regs.wdata[19];
            end
            2'd1: profile_table[profile_index].tm_mask[31:0] <= regs.wdata;
            2'd2: begin
              profile_table[profile_index].tm_mask[TM_SLOTS-1] <= regs.wdata[0];
              profile_table[profile_index].tm_period <= regs.wdata[13:8];
              profile_table[profile_index].cboc_v <= regs.wdata[19:16];
              profile_table[profile_index].cboc_w <= regs.wdata[23:20];
            end
            default: begin
              profile_table[profile_index].tap_early <= regs.wdata[6:0];
              profile_table[profile_index].tap_prompt <= regs.wdata[14:8];
              profile_table[profile_index].tap_late <= regs.wdata[22:16];
              profile_table[profile_index].tap_very_late <= regs.wdata[30:24];
            end
          endcase
        end
      end

      if (overrun_event) begin
        overrun_sticky <= 1'b1;
      end else if (regs.req && regs.we && full_strobe && sched_hit &&
                   (region_offset == OFS_STATUS) && regs.wdata[0]) begin
        overrun_sticky <= 1'b0;
      end

      if (start_late_event) begin
        start_late_sticky <= 1'b1;
      end else if (regs.req && regs.we && full_strobe && sched_hit &&
                   (region_offset == OFS_STATUS) && regs.wdata[1]) begin
        start_late_sticky <= 1'b0;
      end
    end
  end

  // Pack a profile register word
  function automatic logic [REG_DATA_W-1:0] read_profile(input rep_profile_t profile,
                                                         input logic [1:0] word);
    logic [REG_DATA_W-1:0] value;
    value = '0;
    unique case (word)
      2'd0: begin
        value[2:0] = profile.early_late.mode;
        value[3] = profile.early_late.boc61_neg;
        value[10:8] = profile.prompt.mode;
        value[11] = profile.prompt.boc61_neg;
        value[18:16] = profile.data.mode;
        value[19] = profile.data.boc61_neg;
      end
      2'd1: value = profile.tm_mask[31:0];
      2'd2: begin
        value[0] = profile.tm_mask[TM_SLOTS-1];
        value[13:8] = profile.tm_period;
        value[19:16] = profile.cboc_v;
        value[23:20] = profile.cboc_w;
      end
      default: begin
        value[6:0]   = profile.tap_early;
        value[14:8]  = profile.tap_prompt;
        value[22:16] = profile.tap_late;
        value[30:24] = profile.tap_very_late;
      end
    endcase
    return value;
  endfunction

  // Widen channel state
  assign running_all = MAX_CHANNELS'(running);
  assign start_wait_all = MAX_CHANNELS'(start_wait);
  assign stop_wait_all = MAX_CHANNELS'(stop_wait);
  assign start_late_all = MAX_CHANNELS'(start_late);

  // Answer the register bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
      count_high_snapshot <= '0;
      cfg_pending <= 1'b0;
      cfg.we <= 1'b0;
      cfg.channel <= '0;
      cfg.word <= '0;
      cfg.wdata <= '0;
      cfg_read_q <= 1'b0;
      cfg.read_word <= '0;
      state_read_q <= 1'b0;
      state_channel_q <= '0;
    end else begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;

      if (regs.req) begin
        if (regs.we && !full_strobe) begin
          ack_q <= 1'b1;
          err_q <= 1'b1;
        end else if (cfg_hit) begin
          if (regs.we && (page_offset[3:2] == 2'd0) &&
              ({1'b0, regs.wdata[1:0]} >= 3'(NUM_BANDS))) begin
            ack_q <= 1'b1;
            err_q <= 1'b1;
          end else begin
            cfg_pending <= 1'b1;
            cfg.we <= regs.we;
            cfg.channel <= CHAN_ADDR_W'(page_channel);
            cfg.word <= page_offset[3:2];
            cfg.wdata <= regs.wdata;
          end
        end else if (state_hit) begin
          if (regs.we) begin
            ack_q <= 1'b1;
          end else begin
            state_read_q <= 1'b1;
            state_channel_q <= page_channel;
          end
        end else if (profile_hit) begin
          ack_q   <= 1'b1;
          rdata_q <= read_profile(profile_table[profile_index], region_offset[3:2]);
        end else if (sched_hit) begin
          ack_q <= 1'b1;
          unique case (region_offset)
            OFS_CTRL: rdata_q <= {31'd0, enable};
            OFS_STATUS: begin
              rdata_q[0] <= overrun_sticky;
              rdata_q[1] <= start_late_sticky;
              rdata_q[2] <= busy;
              rdata_q[10:8] <= round_index;
            end
            OFS_BLOCK: rdata_q <= block;
            OFS_BUILD: rdata_q <= {16'd0, 8'(NUM_BANDS), 8'(NUM_SLICES)};
            OFS_OVERHEAD_LO: begin
              rdata_q <= overhead_count[31:0];
              count_high_snapshot <= overhead_count[63:32];
            end
            OFS_IDLE_LO: begin
              rdata_q <= idle_count[31:0];
              count_high_snapshot <= idle_count[63:32];
            end
            OFS_OVERHEAD_HI, OFS_IDLE_HI: rdata_q <= count_high_snapshot;
            OFS_ROUNDS: rdata_q <= round_count;
            OFS_OVERRUN_ROUNDS: rdata_q <= overrun_count;
            OFS_COASTED_BLOCKS: rdata_q <= coasted_count;
            OFS_MAX_OVERHEAD: rdata_q <= 32'(max_overhead);
            default: err_q <= 1'b1;
          endcase
        end else begin
          ack_q <= 1'b1;
          err_q <= 1'b1;
        end
      end

      // Serve configuration RAM accesses
      if (cfg.issue) begin
        cfg_pending <= 1'b0;
        if (cfg.we) begin
          ack_q <= 1'b1;
        end else begin
          cfg_read_q <= 1'b1;
          cfg.read_word <= cfg.word;
        end
      end
      if (cfg_read_q) begin
        cfg_read_q <= 1'b0;
        ack_q <= 1'b1;
        rdata_q <= cfg.read_data;
      end

      // Read the channel state a cycle after the request from a registered channel number, so
      // the request address does not load the four channel multiplexers.
      if (state_read_q) begin
        state_read_q <= 1'b0;
        ack_q <= 1'b1;
        rdata_q <= {
          28'd0,
          start_late_all[state_channel_q],
          stop_wait_all[state_channel_q],
          start_wait_all[state_channel_q],
          running_all[state_channel_q]
        };
      end
    end
  end

  // Issue RAM accesses outside the snapshot
  assign cfg.issue  = cfg_pending && !snapshot;

  assign regs.ack   = ack_q;
  assign regs.err   = err_q;
  assign regs.rdata = rdata_q;

endmodule
