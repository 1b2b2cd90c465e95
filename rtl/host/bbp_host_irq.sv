// Interrupt status and record coalescing

module bbp_host_irq
  import bbp_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [IRQ_CAUSES-1:0] cause_event,
    input  logic                  publish,
    input  logic [          15:0] coal_count,
    input  logic [          31:0] coal_timeout,
    input  logic                  status_clear_we,
    input  logic [IRQ_CAUSES-1:0] status_clear,
    input  logic [IRQ_CAUSES-1:0] enable,
    output logic [IRQ_CAUSES-1:0] status,
    output logic                  irq
);

  logic [          15:0] pending_q;
  logic [          31:0] timer_q;
  logic [          15:0] count_limit;
  logic                  count_hit;
  logic                  timeout_hit;
  logic                  records_event;
  logic [IRQ_CAUSES-1:0] set_mask;
  logic [IRQ_CAUSES-1:0] clear_mask;

  // Coalesce published records
  assign count_limit = (coal_count == '0) ? 16'd1 : coal_count;
  assign count_hit = publish && ((pending_q + 16'd1) >= count_limit);
  assign timeout_hit = (coal_timeout != '0) && (pending_q != '0) && (timer_q >= coal_timeout);
  assign records_event = count_hit || timeout_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      timer_q   <= '0;
    end else if (records_event) begin
      pending_q <= '0;
      timer_q   <= '0;
    end else if (publish) begin
      if (pending_q != 16'hFFFF) begin
        pending_q <= pending_q + 16'd1;
      end
      timer_q <= (pending_q == '0) ? 32'd1 : timer_q + 32'd1;
    end else if (pending_q != '0) begin
      if (timer_q != 32'hFFFF_FFFF) begin
        timer_q <= timer_q + 32'd1;
      end
    end
  end

  // Set and clear status
  always_comb begin
    set_mask = cause_event;
    set_mask[IRQ_RECORDS] = cause_event[IRQ_RECORDS] | records_event;
    clear_mask = status_clear_we ? status_clear : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status <= (status & ~clear_mask) | set_mask;
    end
  end

  assign irq = |(status & enable);

endmodule
