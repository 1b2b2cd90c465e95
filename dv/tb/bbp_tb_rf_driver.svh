// RF sample driver for every band

class rf_driver;
  virtual bbp_tb_pins_if pins;
  chandle model;
  int unsigned num_bands;

  // Capture edge of sample 0
  longint edge_of_gen0;
  bit started;

  function new(virtual bbp_tb_pins_if port, chandle handle, int unsigned bands);
    pins = port;
    model = handle;
    num_bands = bands;
  endfunction

  // Generator index at an edge
  function longint gen_at_edge(longint unsigned edge_number);
    return longint'(edge_number) - edge_of_gen0;
  endfunction

  // Generator index at the next edge
  function longint gen_next();
    return gen_at_edge(pins.sample_edge + 1);
  endfunction

  task run();
    pins.rf_i <= '0;
    pins.rf_q <= '0;
    forever begin
      int word;
      longint gen;
      @(negedge pins.clk_sample);

      // Drive mid-cycle
      if (!started) begin
        gen = bbp_model_rf_index(model);
        edge_of_gen0 = longint'(pins.sample_edge) + 1 - gen;
        started = 1'b1;
      end
      word = bbp_model_rf_next(model);
      for (int unsigned band = 0; band < num_bands; band++) begin
        pins.rf_i[band] <= word[8*band+4+:4];
        pins.rf_q[band] <= word[8*band+:4];
      end
    end
  endtask
endclass
