// Host checker

module bbp_host_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_PROD = 3,
    parameter int unsigned NUM_BUS  = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_axil_bvalid,
    input logic                             s_axil_rvalid,
    input logic [AXI_ADDR_W-1:0]            m_axi_awaddr,
    input logic [           7:0]            m_axi_awlen,
    input logic [           3:0]            m_axi_awcache,
    input logic [           2:0]            m_axi_awprot,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic [AXI_DATA_W-1:0]            m_axi_wdata,
    input logic                             m_axi_wlast,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input logic [           1:0]            m_axi_bresp,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready,
    input logic                             w_send,
    input logic                             w_send_last,
    input logic [     REC_W-1:0]            head_data,
    input logic [   NUM_BUS-1:0]            bus_req,
    input logic [   NUM_BUS-1:0]            bus_ack,
    input logic [   NUM_BUS-1:0]            bus_q,
    input logic [  NUM_PROD-1:0]            rec_valid,
    input logic [  NUM_PROD-1:0][REC_W-1:0] rec_data,
    input logic [  NUM_PROD-1:0]            rec_last,
    input logic [  NUM_PROD-1:0]            rec_ready,
    input logic [  NUM_PROD-1:0]            rec_hold,
    input logic                             admit,
    input logic [          15:0]            admit_header,
    input logic [           9:0]            fifo_level,
    input logic                             publish,
    input logic                             rewind,
    input logic [          27:0]            write_index,
    input logic                             write_index_we,
    input logic                             drop_valid,
    input logic [           7:0]            drop_type
);

  logic                      bus_pending_q;
  logic                      error_seen_q;
  logic [31:0]               okay_total_q;
  logic [31:0]               published_total_q;
  logic [NUM_PROD-1:0][8:0]  beats_left_q;
  logic [NUM_PROD-1:0]       in_record_q;

  // Mirror of the write data buffer
  logic [ 1:0]               beat_count_q;
  logic [ 1:0][AXI_DATA_W:0] beat_mirror_q;
  logic                      beat_take;

  // Track the register bus request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_pending_q <= 1'b0;
    end else if (|bus_req) begin
      bus_pending_q <= 1'b1;
    end else if ((|(bus_ack & bus_q)) || s_axil_bvalid || s_axil_rvalid) begin
      bus_pending_q <= 1'b0;
    end
  end

  // Count responses and publications
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen_q      <= 1'b0;
      okay_total_q      <= '0;
      published_total_q <= '0;
    end else begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp != AXI_RESP_OKAY) begin
        error_seen_q <= 1'b1;
      end else if (rewind) begin
        error_seen_q <= 1'b0;
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp == AXI_RESP_OKAY) begin
        okay_total_q <= okay_total_q + 32'd1;
      end
      if (publish) begin
        published_total_q <= published_total_q + 32'd1;
      end
    end
  end

  // Follow record lengths as producers offer them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record_q  <= '0;
      beats_left_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PROD; p++) begin
        if (rec_valid[p] && rec_ready[p]) begin
          in_record_q[p]  <= !rec_last[p];
          beats_left_q[p] <= in_record_q[p] ? beats_left_q[p] - 9'd1 : 9'(rec_data[p][15:8]) - 9'd1;
        end
      end
    end
  end

  // Check valid low in reset
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid);

  // Check responses are always taken
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready);

  // Follow beats through the write data buffer
  assign beat_take = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else begin
      case ({
        w_send, beat_take
      })
        2'b10: begin
          beat_mirror_q[beat_count_q[0]] <= {w_send_last, head_data};
          beat_count_q <= beat_count_q + 2'd1;
        end
        2'b01: begin
          beat_mirror_q[0] <= beat_mirror_q[1];
          beat_count_q <= beat_count_q - 2'd1;
        end
        2'b11: begin
          if (beat_count_q == 2'd1) begin
            beat_mirror_q[0] <= {w_send_last, head_data};
          end else begin
            beat_mirror_q[0] <= beat_mirror_q[1];
            beat_mirror_q[1] <= {w_send_last, head_data};
          end
        end
        default: ;
      endcase
    end
  end

  // Check the write data buffer
  assert property (@(posedge clk) disable iff (!rst_n) beat_count_q <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) w_send |-> beat_count_q < 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid == (beat_count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_take |-> {m_axi_wlast, m_axi_wdata} == beat_mirror_q[0]);

  // Check requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // Check burst length and page
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awlen <= 8'd15 &&
                   (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4)) <= 13'd4096);

  // Check one bus request at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bus_req));
  assert property (@(posedge clk) disable iff (!rst_n) (|bus_req) |-> !bus_pending_q);

  // Check units answer in time
  for (genvar b = 0; b < NUM_BUS; b++) begin : g_bus
    assert property (@(posedge clk) disable iff (!rst_n)
                     bus_req[b] |-> ##[1:REGBUS_TIMEOUT-1] bus_ack[b]);
  end

  // Check the record FIFO level
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= 10'd512);

  // Check producer grants and lengths
  // A header taken while another record is admitted waits in its hold register, and the rest of
  // its record is then taken one beat per offered cycle from the cycle after its admission.
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_ready & in_record_q));
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|(in_record_q & ~rec_hold)) |-> $onehot(rec_ready));
  for (genvar p = 0; p < NUM_PROD; p++) begin : g_prod
    assert property (@(posedge clk) disable iff (!rst_n) rec_hold[p] |-> !rec_ready[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_record_q[p] |-> (rec_ready[p] == !rec_hold[p]));
    assert property (@(posedge clk) disable iff (!rst_n)
                     $rose(rec_hold[p]) |-> $past(rec_valid[p] && rec_ready[p] && !in_record_q[p]));
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[p] && rec_ready[p] && !in_record_q[p] |->
                     (rec_last[p] == (rec_data[p][15:8] == 8'd1)));
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[p] && rec_ready[p] && in_record_q[p] |->
                     (rec_last[p] == (beats_left_q[p] == 9'd1)));
  end

  // Check the surface reserve
  assert property (@(posedge clk) disable iff (!rst_n)
                   admit && (admit_header[7:0] == REC_ACQ_SURFACE) |->
                   (11'(fifo_level) + 11'(admit_header[15:8]) + 11'd448 <= 11'd512));

  // Cover a full FIFO and drops
  c_record_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_level > 10'd506);

  c_drop_correlation :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_type == REC_CORR);

  c_drop_meas_header :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_type == REC_MEAS_HEADER);

  c_drop_meas_channel :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_type == REC_MEAS_CHANNEL);

  // Check publishing follows good responses
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> !error_seen_q);
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> okay_total_q > published_total_q);
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      write_index
  ) |-> $past(
      publish
  ) || $past(
      write_index_we
  ));

endmodule

bind bbp_host bbp_host_sva #(
    .NUM_PROD(NUM_PROD),
    .NUM_BUS (NUM_BUS)
) u_host_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .w_send        (u_dma.w_send),
    .w_send_last   (u_dma.w_send_last),
    .head_data     (head_data),
    .bus_req       (bus_req),
    .bus_ack       (bus_ack),
    .bus_q         (bus_q),
    .rec_valid     (records.valid),
    .rec_data      (records.data),
    .rec_last      (records.last),
    .rec_ready     (records.ready),
    .rec_hold      (u_recfifo.hold_q),
    .admit         (u_recfifo.header_take),
    .admit_header  (u_recfifo.beat_data[15:0]),
    .fifo_level    (fifo_level),
    .publish       (publish),
    .rewind        (rewind),
    .write_index   (write_index),
    .write_index_we(write_index_we),
    .drop_valid    (fifo_drop_valid),
    .drop_type     (fifo_drop_type)
);
