// Record DMA to a circular buffer

module bbp_host_dma
  import bbp_pkg::*;
#(
    localparam int unsigned OFS_W   = 28,
    localparam int unsigned BASE_W  = AXI_ADDR_W - 4,
    localparam int unsigned BEATS_W = 5
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  logic [           3:0] cfg_awcache,
    input  logic [           2:0] cfg_awprot,
    input  logic [    BASE_W-1:0] cfg_base,
    input  logic [     OFS_W-1:0] cfg_size,
    input  logic [     OFS_W-1:0] cfg_read_index,
    input  logic                  write_index_we,
    input  logic [     OFS_W-1:0] write_index_wdata,
    input  logic                  error_clear,
    output logic [     OFS_W-1:0] write_index,
    output logic                  error,
    output logic                  stopped,
    output logic                  busy,
    output logic [           1:0] error_resp,
    output logic                  publish,
    output logic                  error_event,
    output logic                  drop_valid,
    output logic [           7:0] drop_type,
    input  logic                  head_valid,
    input  logic [     REC_W-1:0] head_data,
    output logic                  head_pop,
    output logic                  release_valid,
    output logic [   BEATS_W-1:0] release_beats,
    output logic                  rewind,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready
);

  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned RQ_PTR_W = 2;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned UNITS_4K = 256;

  typedef enum logic [2:0] {
    F_IDLE,
    F_FIT_DIFF,
    F_FIT_WRAP,
    F_FIT_DECIDE,
    F_DROP,
    F_ADDR,
    F_BURST,
    F_DATA
  } front_state_e;

  typedef struct packed {
    logic               drop;
    logic [BEATS_W-1:0] beats;
    logic [7:0]         rec_type;
    logic [1:0]         bursts;
    logic [OFS_W-1:0]   end_offset;
  } rq_entry_t;

  front_state_e                  state_q;
  logic         [   BEATS_W-1:0] length_q;
  logic         [           7:0] type_q;
  logic         [       OFS_W:0] diff_q;
  logic         [     OFS_W-1:0] free_q;
  logic                          indices_ok_q;
  logic         [   BEATS_W-1:0] remaining_q;
  logic         [   BEATS_W-1:0] drop_left_q;
  logic         [     OFS_W-1:0] offset_q;
  logic         [    BASE_W-1:0] addr_units_q;
  logic         [     OFS_W-1:0] to_end_q;
  logic         [   BEATS_W-1:0] burst_beats;
  logic         [           8:0] to_boundary;
  logic         [   BEATS_W-1:0] w_left_q;
  logic         [           1:0] bursts_q;
  logic         [     OFS_W-1:0] spec_q;
  logic         [     OFS_W-1:0] published_q;
  logic                          error_q;
  logic         [           1:0] error_resp_q;

  logic                          awvalid_q;
  logic         [AXI_ADDR_W-1:0] awaddr_q;
  logic         [           7:0] awlen_q;
  logic         [           3:0] awcache_q;
  logic         [           2:0] awprot_q;
  logic                          aw_free;
  logic                          aw_load;
  logic                          aw_take;
  logic                          w_send;
  logic                          b_take;
  logic                          bready_q;
  logic         [   COUNT_W-1:0] outstanding_q;
  logic         [   COUNT_W-1:0] b_count_q;

  // Write data skid buffer
  logic                          w_out_valid_q;
  logic         [AXI_DATA_W-1:0] w_out_data_q;
  logic                          w_out_last_q;
  logic                          w_skid_valid_q;
  logic         [AXI_DATA_W-1:0] w_skid_data_q;
  logic                          w_skid_last_q;
  logic                          w_send_last;
  logic                          w_out_free;

  rq_entry_t    [  RQ_DEPTH-1:0] rq_q;
  logic         [  RQ_PTR_W-1:0] rq_wr_q;
  logic         [  RQ_PTR_W-1:0] rq_rd_q;
  logic         [    RQ_PTR_W:0] rq_count_q;
  logic                          rq_push;
  rq_entry_t                     rq_new;
  rq_entry_t                     rq_head;
  logic                          retire;
  logic                          restart;
  logic         [   BEATS_W-1:0] head_length;

  // Clamp the record length
  assign head_length = (head_data[15:8] == 8'd0) ? BEATS_W'(1) :
                       (head_data[15:8] > 8'd16) ? BEATS_W'(16) : head_data[BEATS_W-1+8:8];

  // Limit a burst to the record, the 4 KB page and the buffer end
  assign to_boundary = 9'(UNITS_4K) - {1'b0, addr_units_q[7:0]};

  always_comb begin
    burst_beats = remaining_q;
    if ({4'd0, burst_beats} > to_boundary) begin
      burst_beats = BEATS_W'(to_boundary);
    end
    if (OFS_W'(burst_beats) > to_end_q) begin
      burst_beats = BEATS_W'(to_end_q);
    end
  end

  // Decode the channel handshakes
  assign aw_free = !awvalid_q || m_axi_awready;
  assign aw_load = (state_q == F_BURST) && aw_free;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_send  = (state_q == F_DATA) && head_valid && !w_skid_valid_q;

  // Ignore a response while no burst waits for one, as after a core reset
  assign b_take  = m_axi_bvalid && m_axi_bready && (outstanding_q != '0);

  // Restart after an error clear
  assign restart = error_clear && stopped;

  // Walk records, plan bursts and send beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= F_IDLE;
      length_q    <= '0;
      type_q      <= '0;
      remaining_q <= '0;
      drop_left_q <= '0;
      w_left_q    <= '0;
      bursts_q    <= '0;
      offset_q    <= '0;
      spec_q      <= '0;
    end else begin
      case (state_q)
        F_IDLE: begin
          if (restart) begin
            spec_q <= published_q;
          end else if (write_index_we) begin
            spec_q <= write_index_wdata;
          end else if (enable && !error_q && head_valid && (rq_count_q < (RQ_PTR_W + 1)'(RQ_DEPTH))) begin
            length_q <= head_length;
            type_q   <= head_data[7:0];
            state_q  <= F_FIT_DIFF;
          end
        end
        F_FIT_DIFF: begin
          state_q <= F_FIT_WRAP;
        end
        F_FIT_WRAP: begin
          state_q <= F_FIT_DECIDE;
        end
        F_FIT_DECIDE: begin
          // A buffer whose indices lie outside it takes nothing, so the DMA never writes past it.
          if (indices_ok_q && (OFS_W'(length_q) <= free_q)) begin
            remaining_q <= length_q;
            offset_q    <= spec_q;
            bursts_q    <= '0;
            state_q     <= F_ADDR;
          end else begin
            drop_left_q <= length_q;
            state_q     <= F_DROP;
          end
        end
        F_DROP: begin
          if (head_valid) begin
            drop_left_q <= drop_left_q - BEATS_W'(1);
            if (drop_left_q == BEATS_W'(1)) begin
              state_q <= F_IDLE;
            end
          end
        end
        F_ADDR: begin
          state_q <= F_BURST;
        end
        F_BURST: begin
          if (aw_free) begin
            w_left_q    <= burst_beats;
            remaining_q <= remaining_q - burst_beats;
            bursts_q    <= bursts_q + 2'd1;
            offset_q    <= (OFS_W'(burst_beats) == to_end_q) ? '0 : offset_q + OFS_W'(burst_beats);
            state_q     <= F_DATA;
          end
        end
        F_DATA: begin
          if (w_send) begin
            w_left_q <= w_left_q - BEATS_W'(1);
            if (w_left_q == BEATS_W'(1)) begin
              if (remaining_q == '0) begin
                spec_q  <= offset_q;
                state_q <= F_IDLE;
              end else begin
                state_q <= F_ADDR;
              end
            end
          end
        end
        default: state_q <= F_IDLE;
      endcase
    end
  end

  // Compute free space in three steps
  always_ff @(posedge clk) begin
    if (state_q == F_FIT_DIFF) begin
      diff_q <= {1'b0, cfg_read_index} - {1'b0, spec_q} - (OFS_W + 1)'(1);
      indices_ok_q <= (cfg_read_index < cfg_size) && (spec_q < cfg_size);
    end
    if (state_q == F_FIT_WRAP) begin
      free_q <= diff_q[OFS_W] ? diff_q[OFS_W-1:0] + cfg_size : diff_q[OFS_W-1:0];
    end
    if (state_q == F_ADDR) begin
      addr_units_q <= cfg_base + BASE_W'(offset_q);
      to_end_q     <= cfg_size - offset_q;
    end
  end

  // Hold the address channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_q <= 1'b0;
    end
  end

  // Reset the address payload, because every output port must be known after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaddr_q  <= '0;
      awlen_q   <= '0;
      awcache_q <= '0;
      awprot_q  <= '0;
    end else if (aw_load) begin
      awaddr_q  <= {addr_units_q, 4'h0};
      awlen_q   <= 8'(burst_beats - BEATS_W'(1));
      awcache_q <= cfg_awcache;
      awprot_q  <= cfg_awprot;
    end
  end

  // Drive the address channel
  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awlen = awlen_q;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = awcache_q;
  assign m_axi_awprot = awprot_q;

  // Send beats through a skid buffer
  // Beats are sent while the skid entry is empty, so WREADY reaches only the buffer and never
  // the record FIFO or the burst state.
  assign w_send_last = (w_left_q == BEATS_W'(1));
  assign w_out_free = !w_out_valid_q || m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_out_valid_q  <= 1'b0;
      w_skid_valid_q <= 1'b0;
    end else if (w_skid_valid_q) begin
      if (m_axi_wready) begin
        w_skid_valid_q <= 1'b0;
      end
    end else if (w_send) begin
      w_out_valid_q  <= 1'b1;
      w_skid_valid_q <= !w_out_free;
    end else if (m_axi_wready) begin
      w_out_valid_q <= 1'b0;
    end
  end

  // Reset the output beat, because every output port must be known after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_out_data_q <= '0;
      w_out_last_q <= 1'b0;
    end else if (w_skid_valid_q) begin
      if (m_axi_wready) begin
        w_out_data_q <= w_skid_data_q;
        w_out_last_q <= w_skid_last_q;
      end
    end else if (w_send && w_out_free) begin
      w_out_data_q <= head_data;
      w_out_last_q <= w_send_last;
    end
  end

  // Hold a beat the output cannot take
  always_ff @(posedge clk) begin
    if (!w_skid_valid_q && w_send && !w_out_free) begin
      w_skid_data_q <= head_data;
      w_skid_last_q <= w_send_last;
    end
  end

  // Drive the write channel
  assign m_axi_wvalid = w_out_valid_q;
  assign m_axi_wdata  = w_out_data_q;
  assign m_axi_wstrb  = '1;
  assign m_axi_wlast  = w_out_last_q;

  // Take every response once out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;

  // Pop beats sent or dropped
  assign head_pop = w_send || ((state_q == F_DROP) && head_valid);

  // Queue records until their responses are in
  always_comb begin
    rq_new.drop       = (state_q == F_DROP);
    rq_new.beats      = length_q;
    rq_new.rec_type   = type_q;
    rq_new.bursts     = bursts_q;
    rq_new.end_offset = offset_q;
  end

  assign rq_push = ((state_q == F_DROP) && head_valid && (drop_left_q == BEATS_W'(1))) ||
                   ((state_q == F_DATA) && w_send && (w_left_q == BEATS_W'(1)) &&
                    (remaining_q == '0));
  assign rq_head = rq_q[rq_rd_q];
  assign retire = (rq_count_q != '0) && !error_q &&
                  (rq_head.drop || (b_count_q >= COUNT_W'(rq_head.bursts)));

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_q[rq_wr_q] <= rq_new;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_wr_q       <= '0;
      rq_rd_q       <= '0;
      rq_count_q    <= '0;
      b_count_q     <= '0;
      outstanding_q <= '0;
      published_q   <= '0;
      error_q       <= 1'b0;
      error_resp_q  <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(aw_take) - COUNT_W'(b_take);

      if (restart) begin
        rq_wr_q    <= '0;
        rq_rd_q    <= '0;
        rq_count_q <= '0;
        b_count_q  <= '0;
        error_q    <= 1'b0;
      end else begin
        if (rq_push) begin
          rq_wr_q <= rq_wr_q + RQ_PTR_W'(1);
        end
        if (retire) begin
          rq_rd_q <= rq_rd_q + RQ_PTR_W'(1);
        end
        rq_count_q <= rq_count_q + (RQ_PTR_W + 1)'(rq_push) - (RQ_PTR_W + 1)'(retire);
        b_count_q <= b_count_q + COUNT_W'(b_take) -
                     ((retire && !rq_head.drop) ? COUNT_W'(rq_head.bursts) : '0);
        if (b_take && (m_axi_bresp != AXI_RESP_OKAY) && !error_q) begin
          error_q      <= 1'b1;
          error_resp_q <= m_axi_bresp;
        end
      end

      if (write_index_we && (state_q == F_IDLE)) begin
        published_q <= write_index_wdata;
      end else if (retire && !rq_head.drop) begin
        published_q <= rq_head.end_offset;
      end
    end
  end

  // Report status and releases
  assign publish = retire && !rq_head.drop;
  assign release_valid = retire;
  assign release_beats = rq_head.beats;
  assign drop_valid = retire && rq_head.drop;
  assign drop_type = rq_head.rec_type;
  assign error_event = b_take && (m_axi_bresp != AXI_RESP_OKAY) && !error_q;
  assign rewind = restart;
  assign write_index = published_q;
  assign error = error_q;
  assign error_resp = error_resp_q;
  assign stopped = error_q && (state_q == F_IDLE) && (outstanding_q == '0) && !awvalid_q &&
                   !w_out_valid_q;
  assign busy = (state_q != F_IDLE) || (outstanding_q != '0) || awvalid_q || w_out_valid_q ||
                (rq_count_q != '0);

endmodule
