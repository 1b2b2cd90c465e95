// Interrupt, PPS and time-mark pins

class pin_monitor;
  virtual bbp_tb_pins_if pins;

  longint unsigned irq_rise_cycles[$];
  longint unsigned pps_rise_cycles[$];
  int unsigned pps_high_cycles[$];
  bit irq_level;
  bit pps_level;
  longint unsigned pps_rise;

  function new(virtual bbp_tb_pins_if port);
    pins = port;
  endfunction

  // Sample mid-cycle
  // A level seen in cycle k is then the one the register drove from the edge that began cycle k.
  task run();
    forever begin
      @(negedge pins.clk);
      if (pins.rst_n !== 1'b1) begin
        irq_level = 1'b0;
        pps_level = 1'b0;
        continue;
      end
      if (pins.irq === 1'b1 && !irq_level) irq_rise_cycles.push_back(pins.cycle);
      if (pins.pps_out === 1'b1 && !pps_level) begin
        pps_rise_cycles.push_back(pins.cycle);
        pps_rise = pins.cycle;
      end
      if (pins.pps_out !== 1'b1 && pps_level)
        pps_high_cycles.push_back(int'(pins.cycle - pps_rise));
      irq_level = pins.irq === 1'b1;
      pps_level = pins.pps_out === 1'b1;

      // Sleep until a pin moves
      @(pins.irq or pins.pps_out or pins.rst_n);
    end
  endtask

  // Wait for the interrupt
  task automatic wait_irq(input int unsigned max_cycles, output bit seen);
    seen = 1'b0;
    repeat (max_cycles) begin
      @(posedge pins.clk);
      if (pins.irq === 1'b1) begin
        seen = 1'b1;
        return;
      end
    end
  endtask

  // Pulse time_mark_in
  task automatic pulse_time_mark(input int unsigned high_cycles, output longint unsigned at_cycle);
    @(posedge pins.clk);
    #($urandom_range(2600, 1) * 1ps);
    pins.time_mark_in = 1'b1;
    at_cycle = pins.cycle;
    repeat (high_cycles) @(posedge pins.clk);
    pins.time_mark_in = 1'b0;
  endtask
endclass
