# M140 casts the refused-drop bit to COUNT_W - 2 bits instead of COUNT_W + 2 before it
# starts the dropped count of a new header. The bit is one wide and count_sum is
# COUNT_W + 2 bits, so both casts zero-extend the same bit to the same value, and the
# mutant is equivalent by the language rules. COUNT_W is the packer's own constant (16).
#
# The FIFO RAM is taken out, so that its read data are free inputs, alike on both sides,
# and its write and read ports are compared as outputs. The proof shows that both versions
# drive the same outputs and registers in every cycle.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_packer_fifo.sv rtl/lbf_packer.sv --top lbf_packer
prep -top lbf_packer
async2sync
flatten
delete t:$mem_v2
expose -input w:u_fifo.rdata
expose w:u_fifo.u_ram.we_i w:u_fifo.u_ram.waddr_i w:u_fifo.u_ram.wdata_i w:u_fifo.u_ram.re_i w:u_fifo.u_ram.raddr_i
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_packer_fifo.sv build/mutants/eqy/M140/lbf_packer.sv --top lbf_packer
prep -top lbf_packer
async2sync
flatten
delete t:$mem_v2
expose -input w:u_fifo.rdata
expose w:u_fifo.u_ram.we_i w:u_fifo.u_ram.waddr_i w:u_fifo.u_ram.wdata_i w:u_fifo.u_ram.re_i w:u_fifo.u_ram.raddr_i
opt_clean -purge

[strategy sat]
use sat
depth 1
