# =============================================================================
# Makefile
# Lint, elaboration, tests, proofs and reports
# =============================================================================

BUILD    ?= build
VARIANTS := edge reach
VARIANT_edge  := 0
VARIANT_reach := 1
NPROC    := $(shell nproc)
JOBS     ?= $(NPROC)
PYTHON   ?= python3
FORMAL_JOBS ?= $(NPROC)
MUTANT_JOBS ?= $(NPROC)
CI_MARKS := not regress and not link_long
# one BLAS thread per pool worker, because every worker is a process of its own
THREAD_ENV := OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 MKL_NUM_THREADS=1

RTL_F    := rtl/jj_dsp.f
RTL_SV   := $(shell find rtl -name '*.sv' | sort)
DV_SV    := $(shell find dv -name '*.sv' | sort)

.PHONY: ci ci-pool all lint lint-verilator lint-slang lint-format elab unit-outputs elab-units test regress link formal mutants ser ser-depth ser-table ser-scan ser-held ser-loop ser-canceller ser-floor ser-reference ser-align ser-phase ser-fixed synth-units synth synth-block gate pnr build-cost master-study clean

all: lint elab test

# Every stage takes its job count from nproc, so a 2-core machine is never
# oversubscribed. The tests, the proofs and the mutant rows share one pytest
# pool, which hands out the longest cases first. The pool prints the mutant
# table at its end and fails on a row that is neither killed, proved nor
# waived, on a row without a result and on more than two waivers.
ci:
	@start=$$(date +%s); $(MAKE) --no-print-directory -j$(NPROC) --output-sync lint elab || exit 1; \
	  echo "ci stage lint and elab: $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); $(MAKE) --no-print-directory ci-pool || exit 1; \
	  echo "ci stage tests, proofs and mutants: $$(( $$(date +%s) - start )) s"

ci-pool:
	JJ_BUILD=$(abspath $(BUILD))/ci $(THREAD_ENV) $(PYTHON) -m pytest -q -ra -n $(JOBS) --dist load --maxschedchunk 1 --durations=40 dv \
	  -m "$(CI_MARKS)" --mutants all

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

# The synthesis wrappers connect their unit with .*, so a port change of the
# unit breaks them. They are elaborated here because no other CI target reads them.
SYN_WRAPPERS := $(sort $(wildcard syn/wrappers/*.sv))

lint-slang:
	@for v in $(VARIANTS); do \
	  echo "slang: $$v"; \
	  slang -q -f $(RTL_F) --top jj_dsp -G VARIANT=$$( [ $$v = reach ] && echo 1 || echo 0 ) || exit 1; \
	  for w in $(SYN_WRAPPERS); do \
	    slang -q -f $(RTL_F) $$w --top $$(basename $$w .sv) \
	      -G VARIANT=$$( [ $$v = reach ] && echo 1 || echo 0 ) || { echo "error: $$w ($$v)"; exit 1; }; \
	  done; \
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
	@$(MAKE) --no-print-directory unit-outputs

# Unit outputs of the top. Every instance placed in jj_dsp is kept as one
# flattened module and the top is deleted before the output checks. The
# ports that are not driven by a flip-flop are written to units-VARIANT.txt
# and must match UNIT_WAIVERS exactly, so a new combinational output and a
# waiver that no longer applies both fail.
UNIT_WAIVERS := rtl/lint/unit_outputs.txt

define unit_scan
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
    tee -q -o $$list.open select -list o:* $(OUT_DRIVERS) %co:+[$(OUT_PINS)] %a %d" \
    > /dev/null 2>&1 && [ -f $$list.open ] || { \
    echo "error: yosys failed, see $(BUILD)/elab/units-$$v.log"; exit 1; }; \
  cat $$list.logic $$list.input $$list.open | sed -e 's/^.*\.//' | sort -u > $$list.bits; \
  sed -e 's/\[[0-9]*\]$$//' $$list.bits | sort -u > $$list
endef

# A waiver names a whole port (u_seq/run_next) or one bit of it
# (u_monitor/status[80]). Prints the unwaived ports and the unused waivers.
define unit_compare
  awk 'NR == FNR { waived[$$1] = 1; port = $$1; if (sub(/\[[0-9]+\]$$/, "", port)) by_bit[port] = 1; next } \
    { port = $$0; sub(/\[[0-9]+\]$$/, "", port); \
      if (port in waived) used[port] = 1; \
      else if ($$0 in waived) used[$$0] = 1; \
      else print "  " ((port in by_bit) ? $$0 : port); } \
    END { for (name in waived) if (!(name in used)) print "  " name " (waived, now a flip-flop)"; }' \
    $(BUILD)/elab/unit-waivers.txt $$list.bits | sort -u
endef

unit-outputs:
	@mkdir -p $(BUILD)/elab
	@sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(UNIT_WAIVERS) | awk '{ print $$1 }' | sort -u \
	  > $(BUILD)/elab/unit-waivers.txt
	@fail=0; for v in $(VARIANTS); do \
	  echo "yosys unit outputs: $$v"; \
	  $(unit_scan); \
	  result=$$($(unit_compare)); \
	  [ -z "$$result" ] || { echo "unit outputs not matching $(UNIT_WAIVERS) ($$v):"; echo "$$result"; fail=1; }; \
	done; exit $$fail

# every unit output that is not a flip-flop, waived or not, outside CI
elab-units:
	@mkdir -p $(BUILD)/elab
	@for v in $(VARIANTS); do \
	  echo "yosys elab-units: $$v"; \
	  $(unit_scan); \
	  echo "unit outputs not driven by a flip-flop ($$v):"; sed 's/^/  /' $$list; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	JJ_BUILD=$(abspath $(BUILD))/test $(THREAD_ENV) $(PYTHON) -m pytest -q -ra -n $(JOBS) --dist load --maxschedchunk 1 dv --ignore=dv/formal \
	  -m "$(CI_MARKS)"

# every case left out of CI: the regress marker, then the long link runs
regress:
	JJ_BUILD=$(abspath $(BUILD))/test $(THREAD_ENV) $(PYTHON) -m pytest -q -ra -n $(JOBS) --dist load --maxschedchunk 1 dv --ignore=dv/formal \
	  -m regress
	$(MAKE) link

# the long back-to-back link runs, two at a time, then the LINK_TIME table of every run in the folder
LINK_JOBS ?= 2
link:
	JJ_BUILD=$(abspath $(BUILD))/test $(THREAD_ENV) $(PYTHON) -m pytest -q -ra -n $(LINK_JOBS) --dist load --maxschedchunk 1 \
	  dv/tests/test_link.py dv/tests/test_seq_top.py -m link_long; status=$$?; \
	  $(PYTHON) dv/tests/test_link.py $(abspath $(BUILD))/test/link; exit $$status

formal:
	JJ_BUILD=$(abspath $(BUILD))/formal $(PYTHON) -m pytest -q -ra -n $(FORMAL_JOBS) --dist load --maxschedchunk 1 dv/formal

mutants:
	JJ_BUILD=$(abspath $(BUILD))/mutants $(PYTHON) dv/mutants/run_mutants.py --build $(abspath $(BUILD))/mutants \
	  --jobs $(MUTANT_JOBS)

# worker processes with one numpy thread each
SER_WORKERS ?= 2
SER_ENV      = $(THREAD_ENV)
SER_SEEDS   ?= 1
SER_WIDE    ?= 2,3
STUDY        = $(SER_ENV) $(PYTHON) dv/model/jj_ser_study.py

# Reference depth sweep, loss table (every row on SER_SEEDS, all but the slowest on
# SER_WIDE) and the lock-entry phase scan. Batches are cached under build/ser/study.
ser: ser-depth ser-table ser-scan

ser-depth:
	@mkdir -p $(BUILD)/ser
	$(STUDY) depth --workers $(SER_WORKERS) --cache $(BUILD)/ser/study --out $(BUILD)/ser/depth.txt
	$(STUDY) phases --out $(BUILD)/ser/phases.txt
	$(STUDY) widths --out $(BUILD)/ser/widths.txt

ser-table:
	@mkdir -p $(BUILD)/ser
	$(STUDY) table --seeds $(SER_SEEDS) --wide-seeds $(SER_WIDE) --workers $(SER_WORKERS) \
	  --cache $(BUILD)/ser/study --out $(BUILD)/ser/table.txt

ser-scan:
	@mkdir -p $(BUILD)/ser
	$(STUDY) scan --variant reach --snr 24.25 --batches 2 --weights 0.02,0.05,0.1 --feeds slicer,sent \
	  --offsets=-32,-16,0,16,32 --workers $(SER_WORKERS) --cache $(BUILD)/ser/study --out $(BUILD)/ser/scan.txt

# the earlier study at the zero-hold link phase, whose designed sets the loop and ser-fixed compare with
ser-held:
	@mkdir -p $(BUILD)/ser
	$(SER_ENV) $(PYTHON) dv/model/jj_float.py ser --variant edge --workers $(SER_WORKERS) --out $(BUILD)/ser/edge.txt \
	  --cache $(BUILD)/ser/cache
	$(SER_ENV) $(PYTHON) dv/model/jj_float.py ser --variant reach --survivor --workers $(SER_WORKERS) \
	  --out $(BUILD)/ser/reach.txt --cache $(BUILD)/ser/cache

# floating-point adaptive loop: coefficient sweeps, SER of the adapted sets and the bounds
LOOP = $(SER_ENV) $(PYTHON) dv/model/jj_loop_float.py --workers $(SER_WORKERS)

ser-loop:
	@mkdir -p $(BUILD)/ser/loop
	$(LOOP) --variant edge --no-ser --data-dfe 9,10,11 --data-ffe 7,9 --out $(BUILD)/ser/loop/edge_coef.txt
	$(LOOP) --variant edge --offsets=-1,0,2 --data-dfe 10 --data-ffe 7 --snrs 21.25,21.5,21.75,22.0 \
	  --out $(BUILD)/ser/loop/edge_ser.txt
	$(LOOP) --variant edge --offsets=-3,-2,-1 --data-dfe 10,11 --data-ffe 9 --snrs 21.5,21.75 \
	  --out $(BUILD)/ser/loop/edge_ser2.txt
	$(LOOP) --variant reach --no-ser --offsets=-3,-2,-1,0,1,2,4 --data-dfe 10,11,12 --data-ffe 5,7,9 \
	  --snrs 25.25 --out $(BUILD)/ser/loop/reach_coef.txt
	$(LOOP) --variant reach --offsets=-3,-2,-1 --data-dfe 11 --data-ffe 9 --snrs 25.0,25.25 \
	  --out $(BUILD)/ser/loop/reach_ser.txt
	$(LOOP) --variant reach --data-reference --offsets=-2 --data-dfe 11 --data-ffe 9 --snrs 25.25 \
	  --out $(BUILD)/ser/loop/reach_refdata.txt
	$(LOOP) --variant reach --lms 5 --offsets=-2 --data-dfe 11 --data-ffe 9 --snrs 25.25 \
	  --out $(BUILD)/ser/loop/reach_lms.txt
	$(LOOP) --variant reach --no-ser --offsets=-2 --data-dfe 11 --data-ffe 5,9 \
	  --train-ffe 4/6/8,3/4/5,2/3/4,4/4/4 --snrs 25.25 --out $(BUILD)/ser/loop/reach_trainffe.txt
	$(LOOP) --variant reach --preset-design --offsets=-2 --data-dfe 11 --data-ffe 9 --snrs 25.25,25.5 \
	  --out $(BUILD)/ser/loop/reach_preset.txt
	$(LOOP) --variant reach --offsets=-2 --data-dfe 11 --data-ffe 9 --snrs 25.5,25.75,26.0 \
	  --out $(BUILD)/ser/loop/reach_ser3.txt

# canceller study of the sum point before the FFE, both variants on two workers, about 12 minutes
ser-canceller:
	@mkdir -p $(BUILD)/ser/canceller
	$(LOOP) --study gradient --out $(BUILD)/ser/canceller/gradient.txt
	$(LOOP) --study sizing --quantized --out $(BUILD)/ser/canceller/sizing.txt
	$(LOOP) --study ranges --out $(BUILD)/ser/canceller/ranges.txt

# master's echo phase from its start to the canceller floor, four points on two workers, about 5 minutes
ser-floor:
	@mkdir -p $(BUILD)/ser/canceller
	$(SER_ENV) $(PYTHON) dv/model/jj_master_floor.py --workers $(SER_WORKERS) --out $(BUILD)/ser/canceller/floor.txt

# reference training from the chosen class at 16 arrival phases with the lane rules and one change each,
# then every class at every arrival phase, about 5 minutes
REFERENCE = $(SER_ENV) $(PYTHON) dv/model/jj_ref_adapt.py --workers $(SER_WORKERS)
ser-reference:
	@mkdir -p $(BUILD)/ser/reference
	$(REFERENCE) --save $(BUILD)/ser/reference/chosen.npz --out $(BUILD)/ser/reference/chosen.txt
	$(REFERENCE) --every-class --rules engine --save $(BUILD)/ser/reference/every.npz \
	  --out $(BUILD)/ser/reference/every.txt

# real part of the adapted FFE against the canceller regressor, and the drift of the misadjustment
ser-align: ser-reference
	$(SER_ENV) $(PYTHON) dv/model/jj_canceller_align.py --workers $(SER_WORKERS) \
	  --sets $(BUILD)/ser/reference/every.npz $(BUILD)/ser/reference/chosen.npz --out $(BUILD)/ser/reference/align.txt

# SER with every pair at the worst arrival phase and at the best, seed 1 per variant, about 20 minutes
ser-phase:
	@mkdir -p $(BUILD)/ser/reference
	$(SER_ENV) $(PYTHON) dv/model/jj_phase_ser.py --workers $(SER_WORKERS) --out $(BUILD)/ser/reference/phase_ser.txt
	$(SER_ENV) $(PYTHON) dv/model/jj_phase_ser.py --best --workers $(SER_WORKERS) \
	  --out $(BUILD)/ser/reference/phase_ser_best.txt

clean:
	rm -rf $(BUILD)

# both variants share one pool of workers, REACH first because its points run longest
ser-fixed:
	@mkdir -p $(BUILD)/ser
	$(SER_ENV) $(PYTHON) dv/model/jj_ser_fixed.py --variant reach,edge --workers $(SER_WORKERS) \
	  --out '$(BUILD)/ser/fixed_{variant}.txt' --cache $(BUILD)/ser/fixed

# unit synthesis and timing at both corners, outside the repository
SYN_BUILD ?= $(abspath ..)/jj_dsp_syn
# The units of the second loop read no field that differs between the variants.
synth-units:
	@for u in decoder tail_dfe ffe_sum regs monitor; do for v in edge reach; do \
	  syn/run_synth.sh $$u $$v $(SYN_BUILD) || exit 1; done; done
	@for u in timing deskew seq err_est; do \
	  syn/run_synth.sh $$u edge $(SYN_BUILD) || exit 1; done

# Full-size synthesis and timing at both corners, unit by unit, both
# variants, one run at a time. The whole block in one run outgrew a shared
# 24 GB machine. The address space of each run is capped, so that a run that
# outgrows the machine stops itself, and its run time and peak memory are kept.
SYN_MEM   ?= 16000000000
SYN_UNITS := canceller ffe_sum tail_dfe decoder seq monitor deskew frontend regs timing \
  pair_map ref_gen adapt preset_load reset_sync bit_sync
synth:
	@mkdir -p $(SYN_BUILD)
	@for v in edge reach; do for u in $(SYN_UNITS); do \
	  prlimit --as=$(SYN_MEM) /usr/bin/time -v -o $(SYN_BUILD)/time_$${u}_$$v.txt \
	    syn/run_synth.sh $$u $$v $(SYN_BUILD) synth || exit 1; done; done

# the whole block in one run, for a machine with the memory to spare
SYN_VARIANTS ?= edge reach
synth-block:
	@mkdir -p $(SYN_BUILD)
	@for v in $(SYN_VARIANTS); do \
	  prlimit --as=$(SYN_MEM) /usr/bin/time -v -o $(SYN_BUILD)/time_dsp_$$v.txt \
	    syn/run_synth.sh dsp $$v $(SYN_BUILD) synth || exit 1; done

# Gate-level test of the whole-block netlist in Icarus with the ASAP7 cell
# models: reset from X with every control output known, then register and
# coefficient accesses. GATE_MODELS can name other models, for example
# Yosys's simlib.v and simcells.v for a netlist of Yosys cells. The flow
# writes the synthesized netlist as 1_2_yosys.v. A flow release that names it
# 1_synth.v needs GATE_NETLIST set.
GATE_VARIANT ?= edge
GATE_NETLIST ?= $(SYN_BUILD)/results/asap7/dsp_$(GATE_VARIANT)/base/1_2_yosys.v
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS  ?= $(sort $(wildcard $(GATE_CELLS)/*RVT*.v)) $(GATE_CELLS)/empty.v
gate:
	@test -n "$(VARIANT_$(GATE_VARIANT))" || { echo "error: GATE_VARIANT must be edge or reach" >&2; exit 1; }
	dv/gate/run_gate.sh $(VARIANT_$(GATE_VARIANT)) $(GATE_NETLIST) $(abspath $(BUILD))/gate $(GATE_MODELS)

# Layout of every unit at the layout sizes of syn/config.mk, PNR_JOBS runs at
# a time with PNR_CORES threads each. The detailed router took up to 14.4 GB
# on one unit, so one run at a time is the default. A REACH run lays out only
# a unit whose netlist differs from EDGE. Every run goes on after a failure of another, and
# the target fails at the end when any layout failed or missed a check.
PNR_BUILD ?= $(abspath ..)/jj_dsp_pnr
PNR_JOBS  ?= 1
PNR_CORES ?= 2
PNR_UNITS := decoder canceller ffe_sum deskew tail_dfe monitor seq regs preset_load frontend \
  pair_map timing ref_gen adapt reset_sync bit_sync
pnr:
	@mkdir -p $(PNR_BUILD)
	@rm -f $(PNR_BUILD)/status.txt
	@{ for u in $(PNR_UNITS); do echo "$$u edge"; done; for u in $(PNR_UNITS); do echo "$$u reach"; done; } | \
	  NUM_CORES=$(PNR_CORES) xargs -P $(PNR_JOBS) -L 1 sh -c \
	    'syn/run_pnr.sh $$0 $$1 $(PNR_BUILD) > $(PNR_BUILD)/summary_$$0_$$1.txt 2>&1; \
	     echo "$$0 $$1 exit $$?" | tee -a $(PNR_BUILD)/status.txt'
	@for u in $(PNR_UNITS); do for v in edge reach; do \
	  awk '$$1 == "target" { row = sprintf("%-18s", $$2); next } \
	    $$1 ~ /^(layout|unrouted|drc|wns_wc_ps|wns_bc_ps|whs_wc_ps|whs_bc_ps)$$/ { \
	      $$1 = $$1 "="; sub(/= /, "="); row = row " " $$0 } \
	    /^error/ { print } END { print row }' $(PNR_BUILD)/summary_$${u}_$$v.txt; done; done
	@test $$(grep -c ' exit 0$$' $(PNR_BUILD)/status.txt) -eq $$(( 2 * $(words $(PNR_UNITS)) )) || \
	  { grep -v ' exit 0$$' $(PNR_BUILD)/status.txt; echo "error: layouts failed or missed" >&2; exit 1; }

# bit-exact master class search and slave lock phase (outside CI)
STUDY_WORKERS ?= 3
master-study:
	@mkdir -p $(BUILD)/study
	$(SER_ENV) $(PYTHON) dv/model/jj_master_study.py --jobs $(STUDY_WORKERS) | tee $(BUILD)/study/master.txt

# CPU seconds of one testbench build with the compiler cache disabled, and the
# clocks per CPU second of the link CI case (outside CI)
COST_ARGS ?= link edge
build-cost:
	$(PYTHON) dv/common/build_cost.py $(COST_ARGS)
