VARIANT ?= ring
VARIANTS := ring axi
SEED ?= 1
JOBS ?= 4
BUILD := build

VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang

LINT_FLAGS := --lint-only -Wall -Irtl/lib +define+DORL_ASSERT_ON rtl/lint/waivers.vlt
# The slow half of the generated code runs only while the model is constructed and settled, so it is compiled
# without optimization to save build time. An optimization level in -CFLAGS would override both.
VL_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2
# Output groups are off, so a mutant build recompiles only the files that its fault changed, whatever
# the job count, instead of the whole group that holds them.
VL_FLAGS := --cc --exe --hierarchical --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Irtl/lib +define+DORL_ASSERT_ON +define+DORL_RAM_FAULTS \
	--verilate-jobs $(JOBS) --output-groups 0 -CFLAGS "-std=c++17" rtl/lint/waivers.vlt dv/tb/hier.vlt \
	--coverage-line --coverage-user
TB_SRCS := $(wildcard dv/tb/*.cpp)
TB_HDRS := $(wildcard dv/tb/*.h)
RTL_SRCS := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
BIND_LISTS := $(wildcard dv/formal/bind.f)
BIND_SRCS := $(wildcard dv/formal/*.sv) $(wildcard dv/cover/*.sv) $(wildcard dv/cover/*.f)

.PHONY: all lint test elab model mutants measure build build-all unit top coverage clean

all: lint test elab

# The model is verilated and compiled in steps instead of with --build. The makefile that --build runs
# with -j gives the two outputs of the slice verilation as separate targets, so make ran two verilations
# of the slice at once into one folder, and a compile could read a file the second was still rewriting.
# The serial make of Vdorl_top.mk finishes the verilation of a build that was stopped part way, which a
# rerun of Verilator skips when its inputs are unchanged.
$(BUILD)/%/Vdorl_top: $(RTL_SRCS) $(TB_SRCS) $(TB_HDRS) $(BIND_LISTS) $(BIND_SRCS) dv/lib/dorl_ram_fault_pkg.sv dv/tb/hier.vlt
	@mkdir -p $(BUILD)/$*
	@echo "build $@ (log $(BUILD)/$*/build.log)"
	@$(VERILATOR) $(VL_FLAGS) -Mdir $(BUILD)/$*/obj --top-module dorl_top \
		-CFLAGS "-DDORL_VARIANT_$(shell echo $* | tr a-z A-Z)" \
		dv/lib/dorl_ram_fault_pkg.sv -f rtl/$*.f $(addprefix -f ,$(BIND_LISTS)) -f dv/cover/$*.f \
		$(abspath $(TB_SRCS)) -o ../Vdorl_top \
		>$(BUILD)/$*/build.log 2>&1 || { tail -40 $(BUILD)/$*/build.log; exit 1; }
	@$(MAKE) -C $(BUILD)/$*/obj -f Vdorl_top_hier.mk -j1 Vdorl_top.mk >>$(BUILD)/$*/build.log 2>&1 && \
		$(MAKE) -C $(BUILD)/$*/obj -f Vdorl_top.mk -j $(JOBS) $(VL_OPT) >>$(BUILD)/$*/build.log 2>&1 || \
		{ tail -40 $(BUILD)/$*/build.log; exit 1; }

build: $(BUILD)/$(VARIANT)/Vdorl_top

build-all: $(foreach v,$(VARIANTS),$(BUILD)/$(v)/Vdorl_top)

LINT_TARGETS := $(foreach v,$(VARIANTS),lint-$(v) lint-$(v)-pnr slang-$(v))
ELAB_TARGETS := $(foreach v,$(VARIANTS),elab-$(v) elab-$(v)-pnr)

lint: $(LINT_TARGETS)

lint-%-pnr:
	$(VERILATOR) $(LINT_FLAGS) +define+DORL_PNR --top-module dorl_top -f rtl/$*.f

lint-%:
	$(VERILATOR) $(LINT_FLAGS) --top-module dorl_top -f rtl/$*.f

slang-%:
	$(SLANG) -q --top dorl_top -Irtl/lib -DDORL_ASSERT_ON -f rtl/$*.f
	$(SLANG) -q --top dorl_top -Irtl/lib -DDORL_PNR -f rtl/$*.f

elab: $(ELAB_TARGETS)

elab-%-pnr:
	bash syn/elab.sh $* -DDORL_PNR

elab-%:
	bash syn/elab.sh $*

TEST_VARIANTS := $(if $(filter command line,$(origin VARIANT)),$(VARIANT),$(VARIANTS))
UNITS := ecc tagpipe trk

unit: $(addprefix unit-,$(UNITS))

unit-%:
	bash dv/unit/$*/run.sh

top: top-$(VARIANT)

top-%: $(BUILD)/%/Vdorl_top
	bash dv/tests/run_tests.sh $* $(SEED)

test: unit $(addprefix top-,$(TEST_VARIANTS))

MEASURE_CASES := latency bandwidth isolation miss_bandwidth correction_1bit correction_2bit correction_3bit \
	ecc_words_1bit ecc_words_2bit ecc_words_3bit

measure: $(addprefix measure-,$(TEST_VARIANTS))

# the figures are written out even when a case fails, and the target still fails
measure-%: $(BUILD)/%/Vdorl_top
	@status=0; bash dv/tests/run_tests.sh $* $(SEED) $(MEASURE_CASES) || status=1; \
	grep -H '^measure ' $(addprefix $(BUILD)/$*/logs/,$(addsuffix @$(SEED).log,$(MEASURE_CASES))) 2>/dev/null | \
		sed 's|.*/logs/||' | tee $(BUILD)/$*/measure.txt; \
	exit $$status

mutants:
	bash dv/mutants/run_mutants.sh

# reads the data that the last make test left, so it runs after it
coverage:
	python3 dv/cover/report.py --out $(BUILD)/coverage --exclude dv/cover/exclusions.txt \
		--known dv/cover/known_issues.txt $(foreach v,$(VARIANTS),$(v)=$(BUILD)/$(v)/logs) \
		$(foreach u,$(UNITS),$(u)=$(BUILD)/cover/$(u))

-include dv/model/model.mk
-include dv/formal/formal.mk
-include syn/syn.mk

clean:
	rm -rf $(BUILD)
