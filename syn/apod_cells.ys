# Generic cell count of the aperture unit at 128 channels, hierarchy kept.
# Run from the repository root: TMPDIR=/tmp yosys -q -s syn/apod_cells.ys (about 15 minutes).
# Every instance keeps its own module, so the hierarchy section of the report adds them up.
! mkdir -p build/syn
read_slang --keep-hierarchy -f rtl/lbf.f --top lbf_apod -G NUM_CHANNELS=128
hierarchy -top lbf_apod
synth -noabc -top lbf_apod
tee -o build/syn/apod_cells.txt stat
