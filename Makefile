# Lawndale-BF build targets.
SHELL := /bin/bash
export TMPDIR := /tmp

FILELIST := rtl/lbf.f
VLT      := rtl/lint/verilator.vlt
SIZES    := 128 16

.PHONY: all lint elab test coverage regress synth formal mutants mutants-proofs pnr gate clean

all: lint elab test

lint:
	@set -e; for n in $(SIZES); do \
	  echo "verilator -Wall, NUM_CHANNELS=$$n"; \
	  verilator --lint-only -Wall $(VLT) -f $(FILELIST) --top-module lbf_top -GNUM_CHANNELS=$$n; \
	  echo "slang, NUM_CHANNELS=$$n"; \
	  slang -q -Werror=width-trunc -f $(FILELIST) --top lbf_top -G NUM_CHANNELS=$$n; \
	done

elab:
	@mkdir -p build/elab
	@set -e; for n in $(SIZES); do \
	  echo "yosys elaboration, NUM_CHANNELS=$$n"; \
	  yosys -q -l build/elab/yosys_$$n.log -p "read_slang -f $(FILELIST) --top lbf_top -G NUM_CHANNELS=$$n; tcl syn/elab_checks.tcl"; \
	done

# Job counts for a shared budget (.ci/run), empty for the scripts' defaults.
TEST_JOBS   ?=
MUTANT_JOBS ?=

test:
	python3 dv/run.py $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

# Merges the coverage data that make test left in build/tests and checks it against the
# targets (dv/coverage/README.rst).
coverage:
	python3 dv/coverage/report.py

regress:
	python3 dv/run.py --list dv/tests.txt --list dv/regress.txt $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

# At most SYNTH_JOBS runs at once, the longest first, because a 128-channel run needs up
# to 6 GB. SYNTH_LAUNCH may name a command that starts each run (a machine-wide slot).
# The whole block at 128 channels is timed without the fanout repair, which would not fit
# the machine's memory (doc/synthesis.rst).
SYNTH_RUNS := top128:lbf_top:128:norepair top16:lbf_top:16 bfsum128:lbf_bfsum:128 \
              apod128:lbf_apod:128 delaygen128:lbf_delaygen:128:norepair backend128:lbf_ddc:128 \
              control128:lbf_control:128 chbuf128:lbf_chbuf:128
SYNTH_JOBS ?= 3
SYNTH_LAUNCH ?=

synth:
	@printf '%s\n' $(SYNTH_RUNS) | tr ':' ' ' | \
	  xargs -P $(SYNTH_JOBS) -L 1 $(SYNTH_LAUNCH) syn/run.sh
	python3 syn/report.py build/syn $(foreach run,$(SYNTH_RUNS),$(firstword $(subst :, ,$(run))))

# Each proof prints its verdict, its mode, its depth and its wall time. A proof that does
# not pass fails the target, whatever sby returned. Then every deliberate test bug of
# dv/formal_bugs.tsv is planted in a copy, and its proof must fail there.
FORMAL_PROOFS := dv/unit/control/formal/control.sby \
                 dv/unit/framer/formal/framer_input.sby \
                 dv/unit/framer/formal/framer_output.sby \
                 dv/unit/packer/formal/packer_fifo.sby \
                 dv/unit/packer/formal/packer.sby \
                 dv/unit/cascade/formal/cascade_fifo.sby \
                 dv/unit/cascade/formal/cascade.sby

formal:
	@mkdir -p build/formal
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  rm -rf build/formal/$$name; mkdir -p build/formal/$$name; \
	  (cd $$(dirname $$proof) && sby -f --prefix $(CURDIR)/build/formal/$$name/run $$name.sby) \
	    > build/formal/$$name.log 2>&1; \
	  runs=0; \
	  for dir in build/formal/$$name/run*; do \
	    [ -f $$dir/config.sby ] || continue; \
	    runs=$$((runs + 1)); \
	    verdict=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	    mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby); \
	    depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby); \
	    seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $$dir/logfile.txt 2>/dev/null); \
	    echo "$$name$${dir#build/formal/$$name/run}: $${verdict:-NO STATUS} ($$mode, depth $$depth, $${seconds:-?} s)"; \
	    [ "$$verdict" = PASS ] || failed=1; \
	  done; \
	  if [ $$runs = 0 ]; then echo "$$name: NO RUN"; failed=1; fi; \
	done; \
	if [ $$failed != 0 ]; then echo "formal: a proof did not pass, see build/formal/*.log"; fi; \
	python3 dv/formal_bugs.py || failed=1; \
	exit $$failed

# The recorded proofs of the deliberate test bugs that the self-test cannot catch are
# checked against the hashes of their inputs here too.
mutants:
	python3 dv/selftest_proofs/prove.py --check
	python3 dv/mutants/mutants.py run $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS) --threads $(if $(filter 1 2,$(MUTANT_JOBS)),1,2))

# Proves every mutant of dv/mutants/eqy/ again and records the verdicts with the hashes of
# their input files in dv/mutants/eqy/proofs.tsv, which make mutants checks.
mutants-proofs:
	python3 dv/mutants/eqy/prove.py --record

# Layout runs, unit by unit at the sizes of doc/layout.rst, smallest first, as
# run:top:NUM_CHANNELS. UNIT picks one run. At most PNR_JOBS flows run at once, and the
# cores are split between them unless PNR_CORES sets each flow's share. Not part of CI.
PNR_RUNS := packer:lbf_packer:- framer:lbf_ols_framer:- cascade:lbf_cascade:- \
            control16:lbf_control:16 chbuf16:lbf_chbuf:16 specfilt:lbf_specfilt:- fft:lbf_fft:- \
            apod8:lbf_apod:8 delaygen8:lbf_delaygen:8 bfsum8:lbf_bfsum:8 ddc:lbf_ddc:-
PNR_JOBS ?= 2
PNR_DIR  ?= $(CURDIR)/build/pnr
PNR_LIST  = $(if $(UNIT),$(filter $(UNIT):%,$(PNR_RUNS)),$(PNR_RUNS))
PNR_FLOWS = $(if $(filter 1,$(words $(PNR_LIST))),1,$(PNR_JOBS))
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_FLOWS) > 0 ? $$(nproc) / $(PNR_FLOWS) : 1 )))

pnr:
	$(if $(PNR_LIST),,$(error UNIT=$(UNIT) is not a run of PNR_RUNS ($(foreach run,$(PNR_RUNS),$(firstword $(subst :, ,$(run)))))))
	@set -o pipefail; mkdir -p $(PNR_DIR); status=0; printf '%s\n' $(PNR_LIST) | tr ':' ' ' | \
	  PNR_DIR=$(PNR_DIR) PNR_CORES=$(PNR_CORES) xargs -P $(PNR_FLOWS) -L 1 syn/pnr/run.sh || status=1; \
	  python3 syn/pnr/report.py --check $(PNR_DIR) $(foreach run,$(PNR_LIST),$(firstword $(subst :, ,$(run)))) \
	    | tee $(PNR_DIR)/report.md || status=1; \
	  exit $$status

# Reset from X of the 16-channel control block, then reset from X and the power-on
# self-test of the 8-channel block, on their synthesized netlists. Not part of CI.
gate:
	syn/pnr/gate.sh

clean:
	rm -rf build
