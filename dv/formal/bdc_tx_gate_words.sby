[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -G Words=1 --top bdc_tx_gate_formal bdc_pkg.sv bdc_ram_1r1w_macro.sv bdc_ram_1r1w_tiled.sv bdc_ram_1r1w.sv bdc_fifo.sv bdc_steady_time.sv bdc_tx_mux_gate.sv bdc_tx_mux.sv bdc_tx_gate_check.sv bdc_tx_late_check.sv bdc_tx_gate_formal.sv
prep -top bdc_tx_gate_formal
select -assert-count 1 t:$check n:*words_check %i
chformal -assert2assume t:$check n:*words_check %d
select -assert-count 1 t:$check r:FLAVOR=assert %i

[files]
rtl/bdc_pkg.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_tx_mux_gate.sv
rtl/ring/bdc_tx_mux.sv
dv/formal/bdc_tx_gate_check.sv
dv/formal/bdc_tx_late_check.sv
dv/formal/bdc_tx_gate_formal.sv
