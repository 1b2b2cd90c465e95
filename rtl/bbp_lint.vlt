`verilator_config

// The core and sample resets are synchronous resets in their own domain and also the
// asynchronous inputs of the band FIFOs' cross-domain reset synchronizers. Verilator reports the
// shared reset net under whichever top-level name it merges it with.
lint_off -rule SYNCASYNCNET -file "*rtl/top/bbp_top.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/lib/bbp_afifo.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/lib/bbp_rst_sync.sv"
