# M273 changes the stacked write select of the two-port macro mapping. That branch is
# elaborated only for a RAM deeper than one macro, and no two-port RAM of the design is
# (the deepest holds 256 words).
#
# The proof reads the wrapper at every size that the design instantiates, at 16 and at 128
# channels (lbf_sram_2p_sets.sv), with the macro mapping and the macros as black
# boxes, and shows the mutated wrappers equal to the originals at every register and
# output. A new RAM size in the design needs a new entry in that file.

[gold]
read_slang -D SYNTHESIS -I rtl -f dv/tb/sg13g2_sram.f rtl/lbf_sram_2p.sv dv/mutants/eqy/lbf_sram_2p_sets.sv --blackboxed-module RM_IHPSG13_2P_1024x16_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_1024x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x16_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x8_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_512x16_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_512x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_512x8_c2_bm_bist --top lbf_sram_2p_sets
prep -top lbf_sram_2p_sets
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -f dv/tb/sg13g2_sram.f build/mutants/eqy/M273/lbf_sram_2p.sv dv/mutants/eqy/lbf_sram_2p_sets.sv --blackboxed-module RM_IHPSG13_2P_1024x16_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_1024x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x16_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_256x8_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_512x16_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_512x32_c2_bm_bist --blackboxed-module RM_IHPSG13_2P_512x8_c2_bm_bist --top lbf_sram_2p_sets
prep -top lbf_sram_2p_sets
memory_map
flatten

[strategy sat]
use sat
depth 1
