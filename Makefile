# =============================================================================
# Makefile
# Lint, elaboration, tests, proofs and reports
# =============================================================================

BUILD    ?= build
VARIANTS := edge reach
VARIANT_edge  := 0
VARIANT_reach := 1
JOBS     ?= $(shell nproc)
PYTHON   ?= python3
FORMAL_JOBS ?= 4

RTL_F    := rtl/jj_dsp.f
RTL_SV   := $(shell find rtl -name '*.sv' | sort)
DV_SV    := $(shell find dv -name '*.sv' | sort)

.PHONY: ci ci-formal ci-sim all lint lint-verilator lint-slang lint-format elab elab-units test link formal mutants ser ser-fixed ser-leak synth-units synth synth-block clean

all: lint elab test

# The proofs run beside the simulations, because the longest proof alone takes
# about as long as the tests and the mutants together.
ci: lint elab
	$(MAKE) -j2 ci-formal ci-sim

ci-formal:
	$(MAKE) formal FORMAL_JOBS=3

ci-sim:
	$(MAKE) test JOBS=5
	$(MAKE) mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for v in $(VARIANTS); do \
	  echo "verilator -Wall: $$v"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module jj_dsp \
	    -GVARIANT=$$( [ $$v = reach ] && echo 1 || echo 0 ) || exit 1; \
	done

lint-slang:
	@for v in $(VARIANTS); do \
	  echo "slang: $$v"; \
	  slang -q -f $(RTL_F) --top jj_dsp -G VARIANT=$$( [ $$v = reach ] && echo 1 || echo 0 ) || exit 1; \
	done

lint-format:
	@fail=0; for f in $(RTL_SV) $(DV_SV); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; fail=1; }; \
	done; exit $$fail

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

# Output checks. The output bits are split and followed through their
# aliases, because an output assigned from a slice of a wider register has no
# cell of its own. The selects fail on a driver other than a flip-flop, on an
# input passed straight through, and on an output bit that no cell drives.
OUT_PINS    := Q,Y,X,CO,RD_DATA,DATA
OUT_DRIVERS := o:* %a %ci:+[$(OUT_PINS)] w:* %d
OUT_FLOPS   := t:\$$dff t:\$$adff t:\$$aldff %u %u
OUT_SPLIT   := splitnets -ports o:* %a
OUT_CHECK   := select -assert-none $(OUT_DRIVERS) $(OUT_FLOPS) %d; \
  select -assert-none o:* %a i:* %i; \
  select -assert-none o:* $(OUT_DRIVERS) %co:+[$(OUT_PINS)] %a %d

elab:
	@mkdir -p $(BUILD)/elab
	@for v in $(VARIANTS); do \
	  echo "yosys elab: $$v"; \
	  yosys -q -l $(BUILD)/elab/$$v.log -p "read_slang -f $(RTL_F) --top jj_dsp \
	    -G VARIANT=$$( [ $$v = reach ] && echo 1 || echo 0 ); \
	    hierarchy -check -top jj_dsp; proc; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert; \
	    flatten; opt_clean; $(OUT_SPLIT); \
	    $(OUT_CHECK)" || exit 1; \
	done

# Unit outputs of the top. Every instance placed in jj_dsp is kept as one
# flattened module and the top is deleted before the output checks. The
# failing ports are listed in units-VARIANT.txt.
elab-units:
	@mkdir -p $(BUILD)/elab
	@fail=0; for v in $(VARIANTS); do \
	  echo "yosys elab-units: $$v"; \
	  list=$(BUILD)/elab/units-$$v.txt; \
	  rm -f $$list $$list.*; \
	  yosys -q -l $(BUILD)/elab/units-$$v.log -p "read_slang -f $(RTL_F) --top jj_dsp \
	    -G VARIANT=$$( [ $$v = reach ] && echo 1 || echo 0 ) --keep-hierarchy; \
	    hierarchy -check -top jj_dsp; proc; opt_clean; \
	    setattr -mod -set keep_hierarchy 1 *\$$jj_dsp.u_* *\$$jj_dsp.u_*.* %d; \
	    select -assert-min 17 A:keep_hierarchy; \
	    flatten; opt_clean; delete jj_dsp; $(OUT_SPLIT); \
	    tee -q -o $$list.logic select -list o:* $(OUT_DRIVERS) $(OUT_FLOPS) %d %co:+[$(OUT_PINS)] %a %i; \
	    tee -q -o $$list.input select -list o:* o:* %a i:* %i %a %i; \
	    tee -q -o $$list.open select -list o:* $(OUT_DRIVERS) %co:+[$(OUT_PINS)] %a %d; \
	    $(OUT_CHECK)" \
	    > /dev/null 2>&1 || { \
	    [ -f $$list.open ] || { echo "error: yosys failed, see $(BUILD)/elab/units-$$v.log"; exit 1; }; \
	    cat $$list.logic $$list.input $$list.open | sed -e 's/^.*\.//' -e 's/\[[0-9]*\]$$//' | sort -u > $$list; \
	    echo "unit outputs not driven by a flip-flop ($$v):"; sed 's/^/  /' $$list; fail=1; }; \
	done; exit $$fail

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	JJ_BUILD=$(abspath $(BUILD))/test $(PYTHON) -m pytest -q -ra -n $(JOBS) --dist worksteal dv --ignore=dv/formal \
	  -m "not link_long"

# the long back-to-back link runs, two at a time
LINK_JOBS ?= 2
link:
	JJ_BUILD=$(abspath $(BUILD))/test $(PYTHON) -m pytest -q -ra -n $(LINK_JOBS) --dist worksteal \
	  dv/tests/test_link.py -m link_long

formal:
	JJ_BUILD=$(abspath $(BUILD))/formal $(PYTHON) -m pytest -q -ra -n $(FORMAL_JOBS) --dist worksteal dv/formal

mutants:
	JJ_BUILD=$(abspath $(BUILD))/mutants $(PYTHON) dv/mutants/run_mutants.py --build $(abspath $(BUILD))/mutants

ser:
	@mkdir -p $(BUILD)/ser
	$(PYTHON) dv/model/jj_float.py ser --variant edge --out $(BUILD)/ser/edge.txt --cache $(BUILD)/ser/cache
	$(PYTHON) dv/model/jj_float.py ser --variant reach --out $(BUILD)/ser/reach.txt --cache $(BUILD)/ser/cache

clean:
	rm -rf $(BUILD)

# both variants run even when the first misses its target
ser-fixed:
	@mkdir -p $(BUILD)/ser
	@status=0; for v in $(VARIANTS); do \
	  $(PYTHON) dv/model/jj_ser_fixed.py --variant $$v --out $(BUILD)/ser/fixed_$$v.txt \
	    --cache $(BUILD)/ser/fixed || status=1; \
	done; exit $$status

# fast loop over every leak, then the bit-exact adaptation at a few
ser-leak:
	@mkdir -p $(BUILD)/ser
	$(PYTHON) dv/model/jj_leak_study.py --variant edge --snr 21.0 --quartets 60000 \
	  --out $(BUILD)/ser/leak_fast_edge.txt
	$(PYTHON) dv/model/jj_leak_study.py --variant reach --snr 24.25 --quartets 60000 \
	  --out $(BUILD)/ser/leak_fast_reach.txt
	$(PYTHON) dv/model/jj_leak_study.py --variant edge --snr 21.0 --measure-snr 22.0 --exact \
	  --leaks 0,1,3,5,7,9 --quartets 240000 --out $(BUILD)/ser/leak_exact_edge.txt
	$(PYTHON) dv/model/jj_leak_study.py --variant reach --snr 24.25 --measure-snr 26.0 --exact \
	  --leaks 0,1,3,5,7,9 --quartets 240000 --out $(BUILD)/ser/leak_exact_reach.txt

# unit synthesis and timing at the slow corner, outside the repository
SYN_BUILD ?= $(abspath ..)/jj_dsp_syn
# The units of the second loop read no field that differs between the variants.
synth-units:
	@for u in decoder tail_dfe ffe_sum regs monitor; do for v in edge reach; do \
	  syn/run_synth.sh $$u $$v $(SYN_BUILD) || exit 1; done; done
	@for u in timing deskew seq err_est; do \
	  syn/run_synth.sh $$u edge $(SYN_BUILD) || exit 1; done

# Full-size synthesis and timing at the slow corner, unit by unit, both
# variants, one run at a time. The whole block in one run outgrew a shared
# 24 GB machine. The address space of each run is capped, so that a run that
# outgrows the machine stops itself, and its run time and peak memory are kept.
SYN_MEM   ?= 16000000000
SYN_UNITS := canceller ffe_sum tail_dfe decoder seq monitor deskew frontend regs timing \
  pair_map ref_gen adapt
synth:
	@mkdir -p $(SYN_BUILD)
	@for v in edge reach; do for u in $(SYN_UNITS); do \
	  prlimit --as=$(SYN_MEM) /usr/bin/time -v -o $(SYN_BUILD)/time_$${u}_$$v.txt \
	    syn/run_synth.sh $$u $$v $(SYN_BUILD) synth || exit 1; done; done

# the whole block in one run, for a machine with the memory to spare
synth-block:
	@mkdir -p $(SYN_BUILD)
	@for v in edge reach; do \
	  prlimit --as=$(SYN_MEM) /usr/bin/time -v -o $(SYN_BUILD)/time_dsp_$$v.txt \
	    syn/run_synth.sh dsp $$v $(SYN_BUILD) synth || exit 1; done
