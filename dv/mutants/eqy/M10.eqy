# ============================================================================
# M10.eqy : exec_wait_q reset value in the ring node
# ============================================================================

[gold]
read_slang -D SYNTHESIS gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_net_crc.sv gold/rtl/sno_net_rx.sv gold/rtl/sno_net_node.sv --top sno_net_node
prep -top sno_net_node
flatten
async2sync
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_net_crc.sv gate/rtl/sno_net_rx.sv gate/rtl/sno_net_node.sv --top sno_net_node
prep -top sno_net_node
flatten
async2sync
memory_map

[match *]
gold-nomatch exec_wait_q

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
