# ============================================================================
# M13.eqy : rx_high_q reset value in the ring node
# ============================================================================

# Registers start from their reset values. The mutated register is left
# unmatched with the receive state that guards its first read.

[gold]
read_slang -D SYNTHESIS gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_net_crc.sv gold/rtl/sno_net_rx.sv gold/rtl/sno_net_node.sv --top sno_net_node
prep -top sno_net_node
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_net_crc.sv gate/rtl/sno_net_rx.sv gate/rtl/sno_net_node.sv --top sno_net_node
prep -top sno_net_node
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[match *]
gold-nomatch u_rx.rx_high_q
gold-nomatch u_rx.data_o
gold-nomatch rx_data
gold-nomatch u_rx.rx_claim_q
gold-nomatch u_rx.rx_open_q
gold-nomatch u_rx.rx_end
gold-nomatch u_rx.rx_good
gold-nomatch u_rx.good_o
gold-nomatch rx_good
gold-nomatch execute

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
