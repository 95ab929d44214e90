# ============================================================================
# net_node.sby : ring node execution
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS sno_rom_pkg.sv sno_pkg.sv sno_net_crc.sv sno_net_rx.sv sno_net_node.sv sno_fv_net_node.sv --top sno_fv_net_node
prep -top sno_fv_net_node

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_net_crc.sv
rtl/sno_net_rx.sv
rtl/sno_net_node.sv
dv/formal/sno_fv_net_node.sv
