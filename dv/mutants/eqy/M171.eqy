# M171 builds the stacked select of the single-port macro mapping also for a RAM that is
# a single macro deep. There the address has no bits above the macro's own, so the select
# is zero, as in the original. No single-port RAM of the design is deeper than one macro
# (the deepest holds 1,024 rows, the depth of the largest macro).
#
# The proof reads the wrapper at every size that the design instantiates, at 16 and at 128
# channels (lbf_sram_1p_sets.sv), with the macro mapping and the macros as black
# boxes, and shows the mutated wrappers equal to the originals at every register and
# output. A new RAM size in the design needs a new entry in that file.

[gold]
read_slang -D SYNTHESIS -I rtl -f dv/tb/sg13g2_sram.f rtl/lbf_sram_1p.sv dv/mutants/eqy/lbf_sram_1p_sets.sv --blackboxed-module RM_IHPSG13_1P_1024x16_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x32_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x8_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x16_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x32_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x8_c3_bm_bist --blackboxed-module RM_IHPSG13_1P_512x16_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_512x32_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_512x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_512x8_c3_bm_bist --top lbf_sram_1p_sets
prep -top lbf_sram_1p_sets
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -f dv/tb/sg13g2_sram.f build/mutants/eqy/M171/lbf_sram_1p.sv dv/mutants/eqy/lbf_sram_1p_sets.sv --blackboxed-module RM_IHPSG13_1P_1024x16_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x32_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_1024x8_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x16_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x32_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_256x8_c3_bm_bist --blackboxed-module RM_IHPSG13_1P_512x16_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_512x32_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_512x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_512x8_c3_bm_bist --top lbf_sram_1p_sets
prep -top lbf_sram_1p_sets
memory_map
flatten

[strategy sat]
use sat
depth 1
