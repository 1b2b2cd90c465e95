// Host checker

module bbp_host_sva
  import bbp_pkg::*;
#(
    parameter int unsigned NUM_PROD = 3,
    parameter int unsigned NUM_BUS  = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    // The byte lane bits of the addresses are ignored, as in the host.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [REG_ADDR_W-1:0]            s_axil_awaddr,
    input logic [REG_ADDR_W-1:0]            s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             s_axil_awvalid,
    input logic                             s_axil_awready,
    input logic [REG_DATA_W-1:0]            s_axil_wdata,
    input logic [           3:0]            s_axil_wstrb,
    input logic                             s_axil_wvalid,
    input logic                             s_axil_wready,
    input logic                             s_axil_arvalid,
    input logic                             s_axil_arready,
    input logic [           1:0]            s_axil_bresp,
    input logic                             s_axil_bvalid,
    input logic                             s_axil_bready,
    input logic [REG_DATA_W-1:0]            s_axil_rdata,
    input logic [           1:0]            s_axil_rresp,
    input logic                             s_axil_rvalid,
    input logic                             s_axil_rready,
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
    input logic                             write_start,
    input logic                             read_start,
    input logic [REG_ADDR_W-1:0]            start_aw_addr,
    input logic [REG_DATA_W-1:0]            start_w_data,
    input logic [           3:0]            start_w_strb,
    input logic [REG_ADDR_W-1:0]            start_ar_addr,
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
    input logic [           9:0]            fifo_level,
    input logic                             publish,
    input logic                             rewind,
    input logic [          27:0]            write_index,
    input logic                             write_index_we
);

  logic                                bus_pending_q;
  logic                                error_seen_q;
  logic [          31:0]               okay_total_q;
  logic [          31:0]               published_total_q;
  logic [           8:0]               beats_left_q;
  logic                                in_record_q;

  // Mirrors of the request holding registers and the write data buffer
  logic                                aw_mirror_valid_q;
  logic [REG_ADDR_W-1:0]               aw_mirror_addr_q;
  logic                                w_mirror_valid_q;
  logic [REG_DATA_W-1:0]               w_mirror_data_q;
  logic [           3:0]               w_mirror_strb_q;
  logic                                ar_mirror_valid_q;
  logic [REG_ADDR_W-1:0]               ar_mirror_addr_q;
  logic                                aw_take;
  logic                                w_take;
  logic                                ar_take;
  logic [REG_ADDR_W-1:0]               aw_expect;
  logic [REG_DATA_W-1:0]               w_data_expect;
  logic [           3:0]               w_strb_expect;
  logic [REG_ADDR_W-1:0]               ar_expect;
  logic [           1:0]               beat_count_q;
  logic [           1:0][AXI_DATA_W:0] beat_mirror_q;
  logic                                beat_take;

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
      in_record_q  <= 1'b0;
      beats_left_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PROD; p++) begin
        if (rec_valid[p] && rec_ready[p]) begin
          if (!in_record_q) begin
            in_record_q  <= !rec_last[p];
            beats_left_q <= 9'(rec_data[p][15:8]) - 9'd1;
          end else begin
            in_record_q  <= !rec_last[p];
            beats_left_q <= beats_left_q - 9'd1;
          end
        end
      end
    end
  end

  // Ready and valid outputs low from the first edge in reset
  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid);

  // Take write responses whenever out of reset
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready);

  // Follow requests through the holding registers
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign aw_expect = aw_mirror_valid_q ? aw_mirror_addr_q : {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
  assign w_data_expect = w_mirror_valid_q ? w_mirror_data_q : s_axil_wdata;
  assign w_strb_expect = w_mirror_valid_q ? w_mirror_strb_q : s_axil_wstrb;
  assign ar_expect = ar_mirror_valid_q ? ar_mirror_addr_q : {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_mirror_valid_q <= 1'b0;
      w_mirror_valid_q  <= 1'b0;
      ar_mirror_valid_q <= 1'b0;
    end else begin
      if (aw_take && !write_start) begin
        aw_mirror_valid_q <= 1'b1;
        aw_mirror_addr_q  <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      end else if (write_start) begin
        aw_mirror_valid_q <= 1'b0;
      end
      if (w_take && !write_start) begin
        w_mirror_valid_q <= 1'b1;
        w_mirror_data_q  <= s_axil_wdata;
        w_mirror_strb_q  <= s_axil_wstrb;
      end else if (write_start) begin
        w_mirror_valid_q <= 1'b0;
      end
      if (ar_take && !read_start) begin
        ar_mirror_valid_q <= 1'b1;
        ar_mirror_addr_q  <= {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
      end else if (read_start) begin
        ar_mirror_valid_q <= 1'b0;
      end
    end
  end

  // Accept only into an empty holding register, so no request is lost
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !aw_mirror_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> !w_mirror_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_mirror_valid_q);

  // Start every accepted request once, with the values it was accepted with
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start |-> (aw_mirror_valid_q || aw_take) && (w_mirror_valid_q || w_take));
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_start |-> (ar_mirror_valid_q || ar_take) && !write_start);
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_start |-> start_aw_addr == aw_expect && start_w_data == w_data_expect &&
                   start_w_strb == w_strb_expect);
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> start_ar_addr == ar_expect);

  // Serve a held write before a held read
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_start |-> !(aw_mirror_valid_q && w_mirror_valid_q));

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

  // Hold at most two beats, send each once and in order
  assert property (@(posedge clk) disable iff (!rst_n) beat_count_q <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) w_send |-> beat_count_q < 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid == (beat_count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_take |-> {m_axi_wlast, m_axi_wdata} == beat_mirror_q[0]);

  // Hold slave responses until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // Hold master requests until taken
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

  // Keep bursts short and inside one 4 KB page
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awlen <= 8'd15 &&
                   (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4)) <= 13'd4096);

  // Serve one register bus request at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bus_req));
  assert property (@(posedge clk) disable iff (!rst_n) (|bus_req) |-> !bus_pending_q);

  // Units acknowledge within the timeout
  for (genvar b = 0; b < NUM_BUS; b++) begin : g_bus
    assert property (@(posedge clk) disable iff (!rst_n)
                     bus_req[b] |-> ##[1:REGBUS_TIMEOUT-1] bus_ack[b]);
  end

  // Never overfill the record FIFO
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= 10'd512);

  // Grant one producer and finish its record
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_ready));
  for (genvar p = 0; p < NUM_PROD; p++) begin : g_prod
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[p] && rec_ready[p] && !rec_last[p] |=> rec_ready[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[p] && rec_ready[p] && !in_record_q |->
                     (rec_last[p] == (rec_data[p][15:8] == 8'd1)));
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[p] && rec_ready[p] && in_record_q |->
                     (rec_last[p] == (beats_left_q == 9'd1)));

    // A surface record is taken only while 448 beats stay free after it
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[p] && rec_ready[p] && !in_record_q &&
                     (rec_data[p][7:0] == REC_ACQ_SURFACE) |->
                     (11'(fifo_level) + 11'(rec_data[p][15:8]) + 11'd448 <= 11'd512));
  end

  // Publish only after good responses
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
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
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
    .write_start   (write_start),
    .read_start    (read_start),
    .start_aw_addr (aw_addr),
    .start_w_data  (w_data),
    .start_w_strb  (w_strb),
    .start_ar_addr (ar_addr),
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
    .fifo_level    (fifo_level),
    .publish       (publish),
    .rewind        (rewind),
    .write_index   (write_index),
    .write_index_we(write_index_we)
);
