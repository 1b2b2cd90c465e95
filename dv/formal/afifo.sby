[tasks]
order
resets
cover_order
cover_resets

[options]
order: mode bmc
order: depth 36
resets: mode bmc
resets: depth 36
cover_order: mode cover
cover_order: depth 60
cover_resets: mode cover
cover_resets: depth 60
multiclock on

[engines]
smtbmc boolector

[script]
order: read_slang --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
cover_order: read_slang --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
resets: read_slang -D RESETS_ANYWHERE --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
cover_resets: read_slang -D RESETS_ANYWHERE --top formal_afifo bbp_sync.sv bbp_rst_sync.sv bbp_afifo.sv formal_afifo.sv
prep -top formal_afifo

[files]
../../rtl/lib/bbp_sync.sv
../../rtl/lib/bbp_rst_sync.sv
../../rtl/lib/bbp_afifo.sv
formal_afifo.sv
