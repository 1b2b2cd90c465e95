rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_record_if.sv
rtl/lib/bbp_ram_sp.sv
rtl/host/bbp_host_irq.sv
rtl/host/bbp_host_recfifo.sv
rtl/host/bbp_host_dma.sv
rtl/host/bbp_host_port.sv
rtl/host/bbp_host.sv
rtl/host/bbp_host_port_sva.sv
rtl/host/bbp_host_sva.sv
dv/units/host/tb_host.sv
