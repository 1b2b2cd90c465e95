rtl/lib/bbp_sync.sv
rtl/lib/bbp_rst_sync.sv
rtl/lib/bbp_afifo.sv
rtl/lib/bbp_afifo_sva.sv
dv/units/lib/tb_afifo.sv
