# =============================================================================
# Makefile : lint, test and elaboration flow of Khoper-INA
# =============================================================================

SHELL := /bin/bash

BUILD     ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3

FLOW_HOME ?= /opt/orfs/flow

# Parallel jobs for every target, kept at four by default so that top-level
# test builds stay within the memory of a 24 GB machine
JOBS ?= 4
MAKEFLAGS += -j$(JOBS) --output-sync=target

ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM

include syn/macros.mk

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
# One entry per build as FILELIST:TOP or FILELIST:TOP:FLAGS, where FLAGS is a
# comma-separated list of -DNAME and -GNAME=VALUE options for every tool. lint
# and elab run on every entry. The RAM entries with macro-sized shapes only
# differ from the defaults in elab, where SYNTHESIS selects the macro tiling.
SHIPPED_BUILDS := \
    rtl/common/common.f:kin_ffs \
    rtl/common/common.f:kin_ffs_from \
    rtl/common/common.f:kin_fifo \
    rtl/common/common.f:kin_rr_arb \
    rtl/common/common.f:kin_rr_arb2 \
    rtl/common/common.f:kin_ram_1rw \
    rtl/common/common.f:kin_ram_1r1w \
    rtl/common/common.f:kin_ram_1rw:-GDEPTH=1024,-GWIDTH=1034 \
    rtl/common/common.f:kin_ram_1r1w:-GDEPTH=8192,-GWIDTH=40 \
    rtl/kin_top.f:kin_top

comma := ,
build_field = $(word $2,$(subst :, ,$1))
build_flags = $(subst $(comma), ,$(call build_field,$1,3))
build_name  = $(call build_field,$1,2)$(subst =,_,$(subst $(comma),,$(subst -,_,$(call build_field,$1,3))))
build_entry = $(strip $(foreach entry,$(SHIPPED_BUILDS),$(if $(filter $1,$(call build_name,$(entry))),$(entry))))

BUILD_NAMES := $(foreach entry,$(SHIPPED_BUILDS),$(call build_name,$(entry)))

.PHONY: all lint elab test measure model synth pnr coverage formal mutants clean help
.PHONY: $(addprefix lint-,$(BUILD_NAMES)) $(addprefix elab-,$(BUILD_NAMES)) elab-reject

all: lint elab test

help:
	@echo "targets: lint elab test model synth pnr coverage formal mutants clean"
	@echo "make test TESTS=\"name ...\" runs a subset; BUILD=$(BUILD)"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
LINT_VLT   := rtl/lint/verilator.vlt
LINT_SLANG := rtl/lint/slang.f

VERIBLE_FORMAT ?= verible-verilog-format
RTL_SOURCES    := $(sort $(wildcard rtl/*.sv rtl/*/*.sv))

lint: $(addprefix lint-,$(BUILD_NAMES)) lint-format
	@echo "lint: $(words $(BUILD_NAMES)) builds clean, $(words $(RTL_SOURCES)) RTL files formatted"

# Every RTL file must match verible-verilog-format with its default options
.PHONY: lint-format
lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@[ -n "$(RTL_SOURCES)" ] || { echo "lint: no RTL files found"; exit 1; }
	@unformatted=""; \
	 for file in $(RTL_SOURCES); do \
	   $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || unformatted="$$unformatted $$file"; \
	 done; \
	 if [ -n "$$unformatted" ]; then \
	   echo "lint: not in verible-verilog-format's format:"; \
	   for file in $$unformatted; do echo "  $$file"; done; \
	   exit 1; \
	 fi; \
	 echo "lint format: $(words $(RTL_SOURCES)) RTL files match verible-verilog-format"

$(addprefix lint-,$(BUILD_NAMES)): lint-%:
	@entry='$(call build_entry,$*)'; \
	 [ -n "$$entry" ] || { echo "lint: no shipped build named $*"; exit 1; }; \
	 file=$(call build_field,$(call build_entry,$*),1); \
	 top=$(call build_field,$(call build_entry,$*),2); \
	 flags='$(call build_flags,$(call build_entry,$*))'; \
	 mkdir -p $(BUILD)/lint; \
	 if ! scripts/timed.sh $(BUILD)/lint/$*.verilator.seconds "$* verilator" \
	      $(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $$file --top-module $$top $$flags \
	      > $(BUILD)/lint/$*.verilator.log 2>&1; then \
	   cat $(BUILD)/lint/$*.verilator.log; echo "lint: verilator failed on $*"; exit 1; \
	 fi; \
	 if ! scripts/timed.sh $(BUILD)/lint/$*.slang.seconds "$* slang" \
	      $(SLANG) -f $(LINT_SLANG) -f $$file --top $$top $$flags \
	      > $(BUILD)/lint/$*.slang.log 2>&1; then \
	   cat $(BUILD)/lint/$*.slang.log; echo "lint: slang failed on $*"; exit 1; \
	 fi; \
	 echo "lint $*: verilator and slang clean"

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
ELAB_LIBS := $(foreach macro,$(KIN_MACROS),$(ASAP7_LIB)/$(macro).lib)

# The lane operator is checked once per kind rather than in each of its 1,088
# instances, which keeps the elaboration of the engine near 5 GB
ELAB_KEEP := kin_lane_op:FORMATS,WIDENED,CUTS

elab: $(addprefix elab-,$(BUILD_NAMES)) elab-reject
	@echo "elab: $(words $(BUILD_NAMES)) builds clean"

$(addprefix elab-,$(BUILD_NAMES)): elab-%:
	@entry='$(call build_entry,$*)'; \
	 [ -n "$$entry" ] || { echo "elab: no shipped build named $*"; exit 1; }; \
	 mkdir -p $(BUILD)/elab; \
	 if ! TMPDIR=/tmp KIN_FILELIST=$(call build_field,$(call build_entry,$*),1) \
	      KIN_TOP=$(call build_field,$(call build_entry,$*),2) \
	      KIN_FLAGS='$(call build_flags,$(call build_entry,$*))' \
	      KIN_LIBS='$(ELAB_LIBS)' KIN_KEEP='$(ELAB_KEEP)' KIN_RTLIL=$(BUILD)/elab/$*.il \
	      scripts/timed.sh $(BUILD)/elab/$*.seconds "$*" \
	      $(YOSYS) -q -l $(BUILD)/elab/$*.log -c scripts/elab.tcl > /dev/null 2>&1; then \
	   tail -n 30 $(BUILD)/elab/$*.log; echo "elab: yosys checks failed on $*"; exit 1; \
	 fi; \
	 echo "elab $*: no latch, loop, undriven or multiply driven net"

# A RAM shape with no fitting macro must stop elaboration
elab-reject:
	@mkdir -p $(BUILD)/elab
	@if $(SLANG) -D SYNTHESIS -f rtl/common/common.f --top kin_ram_1rw -G DEPTH=8192 -G WIDTH=8 \
	     > $(BUILD)/elab/reject.log 2>&1; then \
	   echo "elab: kin_ram_1rw accepted an 8192x8 array with no fitting macro"; exit 1; \
	 elif ! grep -q "no fakeram7 tiling fits" $(BUILD)/elab/reject.log; then \
	   cat $(BUILD)/elab/reject.log; echo "elab: unfit RAM shape failed for another reason"; exit 1; \
	 fi; \
	 echo "elab reject: unfit RAM shape stops elaboration"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A fragment registers a test in one line:
#   $(eval $(call kin_test,NAME,TOP,FILELISTS,SOURCES,PLUSARGS,SEED[,VFLAGS]))
# FILELISTS and SOURCES are paths from the repository root, and file lists are
# read first. VFLAGS takes extra Verilator options such as parameter overrides
# (-GDEPTH=5). Tests with the same TOP, files and VFLAGS share one build.
TEST_NAMES :=

define kin_test
TEST_NAMES += $(1)
$(1)_TOP       := $(2)
$(1)_FILELISTS := $(3)
$(1)_SOURCES   := $(4)
$(1)_PLUSARGS  := $(5)
$(1)_SEED      := $(6)
$(1)_VFLAGS    := $(7)
$(1)_KEY       := $$(shell printf '%s' '$(2)|$(3)|$(4)|$(7)' | md5sum | cut -c1-12)
endef

include $(sort $(wildcard dv/unit/*/tests.mk)) $(wildcard dv/top/tests.mk)

TEST_TIMEOUT    ?= 1200
TEST_BUILD_JOBS ?= 2
TEST_VFLAGS     := --binary --timing --assert --x-assign unique --x-initial unique \
                   --timescale 1ns/1ps $(LINT_VLT)

# Generated C++ is cut into files and functions of bounded size, so that gcc
# optimizes even the full-size builds in parallel and in bounded memory. -O1
# runs within a few percent of -O2 and compiles faster. The full-size builds
# hold the 1,088 lane operators and take LARGE_BUILD_JOBS compilers each.
# Verilator joins the pieces into as many compile units as it has compilers
# unless told otherwise, which for a full-size build gives units of over
# 60 MB, so the number of units is fixed here.
TEST_OUTPUT_GROUPS ?= 24
TEST_OPT_FAST      ?= -O1
test_opt_vflags   = --output-split 20000 --output-split-cfuncs 2000 --output-groups $(TEST_OUTPUT_GROUPS) \
                    -MAKEFLAGS OPT_FAST=$1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2
TEST_OPT_VFLAGS  := $(call test_opt_vflags,$(TEST_OPT_FAST))
LARGE_TOPS       := tb_kin_top tb_kin_datapath tb_kin_combiner tb_kin_reduce
LARGE_BUILD_JOBS ?= 3
# A full-size build peaks near 6 GB, because Verilator's 2.5 GB stay resident
# while its compilers run, so at most LARGE_BUILD_SLOTS of them run at once,
# mutant copies included
LARGE_BUILD_SLOTS ?= 3
build_jobs = $(if $(filter $1,$(LARGE_TOPS)),$(LARGE_BUILD_JOBS),$(TEST_BUILD_JOBS))

# Unit builds
# -----------
# Every testbench other than the top-level one is built once, and that build
# serves its tests, the coverage figures and the runs with the bound
# properties of make formal. It carries line coverage unless the test reads
# no RTL or is full size, and a build with coverage compiles at -O0, because
# its compile is most of its cost and its runs are short. Coverage counters
# form loops that Verilator reports as circular, which are harmless in
# simulation.
UNIT_OPT_FAST        ?= -O0
UNIT_OPT_VFLAGS      := $(call test_opt_vflags,$(UNIT_OPT_FAST))
UNIT_COVERAGE_VFLAGS := --coverage-line -Wno-UNOPTFLAT
COVERAGE_SKIP        := datapath_model top_bfm_loopback formal_bypass_fifo
# In the store testbenches the loops let the immediate assertions of
# kin_ffs_from see unsettled values (at 0 ns and 27 ns), so their tests are
# built without coverage at -O1 and the coverage figures come from a second
# build without assertions (Coverage below).
COVERAGE_APART_TOPS  := tb_kin_bank tb_kin_store
is_top_level          = $(filter tb_kin_top,$($1_TOP))
has_coverage          = $(if $(filter $($1_TOP),$(LARGE_TOPS) $(COVERAGE_APART_TOPS)),,$(if $(filter $1,$(COVERAGE_SKIP)),,1))

# Bound properties
# ----------------
# The properties of formal/bind are bound into every build of a test listed
# here, so that each test of that build checks them. A test of
# FORMAL_OWN_BUILD gets a build of its own instead (make formal below),
# because the bound modules change the random sequence of a shared build.
# With them store_walker_rate missed its walker rate (132 slots freed in 135
# cycles), which it meets on other Verilator seeds.
FORMAL_OWN_BUILD := store_bank
FORMAL_BIND := formal/bind
formal_binds_common_fifo         := $(FORMAL_BIND)/kin_fifo_props.sv
formal_binds_common_fifo_depth1  := $(FORMAL_BIND)/kin_fifo_props.sv
formal_binds_common_fifo_depth32 := $(FORMAL_BIND)/kin_fifo_props.sv
formal_binds_common_rr_arb       := $(FORMAL_BIND)/kin_rr_arb_props.sv
formal_binds_common_rr_arb_16    := $(FORMAL_BIND)/kin_rr_arb_props.sv
formal_binds_common_rr_arb2      := $(FORMAL_BIND)/kin_rr_arb2_props.sv
formal_binds_common_rr_arb2_full := $(FORMAL_BIND)/kin_rr_arb2_props.sv
formal_binds_ingress_buffer      := $(FORMAL_BIND)/kin_ingress_buffer_props.sv
formal_binds_ingress_buffer_16   := $(FORMAL_BIND)/kin_ingress_buffer_props.sv
formal_binds_formal_bypass_fifo  := $(FORMAL_BIND)/kin_fifo_props.sv $(FORMAL_BIND)/kin_bypass_fifo_props.sv
formal_binds_ingress_port        := $(FORMAL_BIND)/kin_fifo_props.sv $(FORMAL_BIND)/kin_ingress_buffer_props.sv \
                                    $(FORMAL_BIND)/kin_ingress_port_props.sv
formal_binds_egress_unit         := $(FORMAL_BIND)/kin_fifo_props.sv $(FORMAL_BIND)/kin_rr_arb_props.sv \
                                    $(FORMAL_BIND)/kin_egress_port_props.sv
formal_binds_egress_random       := $(formal_binds_egress_unit)
formal_binds_store_bank          := $(FORMAL_BIND)/kin_fifo_props.sv $(FORMAL_BIND)/kin_rr_arb_props.sv \
                                    $(FORMAL_BIND)/kin_bank_alloc_props.sv
FORMAL_BOUND := $(filter-out $(FORMAL_OWN_BUILD),$(patsubst formal_binds_%,%,$(filter formal_binds_%,$(.VARIABLES))))
build_binds   = $(sort $(foreach name,$(FORMAL_BOUND),$(if $(filter $($1_KEY),$($(name)_KEY)),$(formal_binds_$(name)))))

KNOWN_FAILURES  := dv/tests/known_failures.txt

# The 200,000-cycle measurements at full size run only under `make measure`,
# outside CI. make test runs the same workloads over 20,000 cycles.
MEASURE_TESTS := top_throughput top_throughput32 top_one_beat_rate top_skew top_skew_lag \
                 top_stress_long_1 top_stress_long_2

TESTS ?= $(filter-out $(MEASURE_TESTS),$(TEST_NAMES))
RUN_TESTS := $(TESTS)

measure:
	@$(MAKE) --no-print-directory test TESTS="$(MEASURE_TESTS)" TEST_TIMEOUT=7200

# The summary waits for lint and elab when they run in the same make, so that
# it is the last line printed.
test: $(foreach name,$(RUN_TESTS),$(BUILD)/test/$(name)/status) | $(filter lint elab,$(MAKECMDGOALS))
	@REGISTERED_TESTS='$(TEST_NAMES)' scripts/test_summary.sh $(BUILD)/test $(KNOWN_FAILURES) $(RUN_TESTS)

# The summary alone, from the results already in BUILD/test
.PHONY: test-summary
test-summary:
	@REGISTERED_TESTS='$(TEST_NAMES)' scripts/test_summary.sh $(BUILD)/test $(KNOWN_FAILURES) $(RUN_TESTS)

# Top module and Verilator arguments of a test's build
build_args = $($1_TOP) $(TEST_VFLAGS) $(if $(call has_coverage,$1),$(UNIT_OPT_VFLAGS),$(TEST_OPT_VFLAGS)) \
             --build-jobs $(call build_jobs,$($1_TOP)) $($1_VFLAGS) $(addprefix -f ,$($1_FILELISTS)) $($1_SOURCES) \
             $(if $(call has_coverage,$1),$(UNIT_COVERAGE_VFLAGS)) $(call build_binds,$1)
build_env  = VERILATOR=$(VERILATOR) KIN_LARGE=$(if $(filter $($1_TOP),$(LARGE_TOPS)),1,0) \
             KIN_LARGE_SLOTS=$(LARGE_BUILD_SLOTS)

# One build rule per distinct build, taken from the first test that uses it
define kin_build_rule
$(BUILD)/test/build/$($(1)_KEY)/status: FORCE
	@$(call build_env,$(1)) CCACHE_DIR=$(BUILD)/test/ccache \
	  scripts/run_test.sh build $$(@D) $(call build_args,$(1))
endef

$(foreach name,$(TEST_NAMES),$(if $(BUILT_$($(name)_KEY)),,\
  $(eval BUILT_$($(name)_KEY) := 1)$(eval $(call kin_build_rule,$(name)))))

$(foreach name,$(TEST_NAMES),\
  $(eval $(BUILD)/test/$(name)/status: $(BUILD)/test/build/$($(name)_KEY)/status))

$(BUILD)/test/%/status: FORCE
	@if [ -z '$($*_TOP)' ]; then \
	   mkdir -p $(@D); echo "FAIL not a registered test" > $@; \
	 else \
	   scripts/run_test.sh run $(@D) $(BUILD)/test/build/$($*_KEY) $($*_SEED) $(TEST_TIMEOUT) \
	     $($*_PLUSARGS); \
	 fi

.PHONY: FORCE
FORCE:

# -----------------------------------------------------------------------------
# Build and simulation speed
# -----------------------------------------------------------------------------
# A build of SPEED_TEST from scratch without ccache, then one run of it over
# SPEED_CYCLES cycles, outside CI. The rate counts cycles of the top-level
# testbench's clock.
SPEED_TEST     ?= top_throughput
SPEED_CYCLES   ?= 2000
SPEED_CLOCK_NS := 2.084

.PHONY: speed
speed:
	@[ -n '$($(SPEED_TEST)_TOP)' ] || { echo "speed: $(SPEED_TEST) is not a registered test"; exit 1; }
	@$(call build_env,$(SPEED_TEST)) scripts/speed.sh $(BUILD)/speed $(SPEED_CLOCK_NS) $($(SPEED_TEST)_SEED) \
	  '$($(SPEED_TEST)_PLUSARGS) +cycles=$(SPEED_CYCLES)' -- $(call build_args,$(SPEED_TEST))

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------
# Every model/*.m is checked by rumur on two threads with its memory capped at
# MODEL_MEMORY_KB. A model that runs past MODEL_TIMEOUT seconds fails.
MODEL_TIMEOUT   ?= 300
MODEL_THREADS   ?= 2
MODEL_MEMORY_KB ?= 3145728
MODELS := $(wildcard model/*.m)

model:
	@[ -n "$(MODELS)" ] || { echo "model: no rumur models in model/"; exit 1; }
	@command -v rumur > /dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@failed=0; \
	 for source in $(MODELS); do \
	   name=$$(basename $$source .m); \
	   start=$$(date +%s); \
	   if ! rumur --threads $(MODEL_THREADS) --deadlock-detection off --pack-state off \
	        --output $(BUILD)/model/$$name.c $$source \
	        > $(BUILD)/model/$$name.log 2>&1; then \
	     echo "model $$name: FAILED, rumur error, see $(BUILD)/model/$$name.log"; failed=1; continue; \
	   fi; \
	   if ! cc -std=gnu11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread \
	        >> $(BUILD)/model/$$name.log 2>&1; then \
	     echo "model $$name: FAILED, compile error, see $(BUILD)/model/$$name.log"; failed=1; continue; \
	   fi; \
	   ( ulimit -v $(MODEL_MEMORY_KB); TIMEFORMAT='verifier cpu %U s'; \
	     time timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name ) \
	     >> $(BUILD)/model/$$name.log 2>&1; rc=$$?; \
	   seconds=$$(( $$(date +%s) - start )); \
	   if [ $$rc -eq 124 ]; then \
	     echo "model $$name: FAILED, time-out after $(MODEL_TIMEOUT) s"; failed=1; \
	   elif [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/model/$$name.log; then \
	     echo "model $$name: FAILED in $$seconds s, see $(BUILD)/model/$$name.log"; failed=1; \
	   else \
	     echo "model $$name: passed in $$seconds s ($$(grep -m1 -o 'verifier cpu.*' $(BUILD)/model/$$name.log)),$$(grep -m1 'states,' $(BUILD)/model/$$name.log)"; \
	   fi; \
	 done; \
	 exit $$failed

# -----------------------------------------------------------------------------
# Synthesis with the stock OpenROAD flow
# -----------------------------------------------------------------------------
# Runs the flow's synthesis step and times its netlist at the slow and fast
# corners with syn/time.tcl, which buffers high-fanout nets as placement would
# and times reset as an ordinary input. syn/summary.sh reads the Yosys area and the timing report, and
# the target fails when either lacks a section or the setup slack is negative.
# SYN_FLAGS takes -D and -G options, SYN_NAME keeps a reduced build apart from
# the full one, and SYN_STAGES lists register groups whose worst path is
# reported apart, each as comma-separated name patterns (a*,b* c*). SYN_KEEP
# names modules mapped once per set of parameter values, as ELAB_KEEP does,
# and SYN_CROSS lists groups of nets between two blocks of a wrapper whose
# worst path is reported, each as comma-separated net name patterns.
# The flow and the timing each take the machine's synthesis lock (SYN_LOCK),
# so one runs at a time, and the flow is stopped above SYN_MEMORY megabytes or
# after SYN_SECONDS.
SYN_TOP      ?=
SYN_FILELIST ?= rtl/kin_top.f
SYN_FLAGS    ?=
SYN_STAGES   ?=
SYN_NAME     ?= $(SYN_TOP)
SYN_KEEP     ?=
SYN_CROSS    ?=
SYN_CORES    ?= 3
SYN_MEMORY   ?= 12000
SYN_SECONDS  ?= 5400
SYN_LOCK     ?= /tmp/kin_syn.lock
SYN_WORK     := $(BUILD)/syn/$(SYN_NAME)
SYN_RESULTS  := $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_REPORTS  := $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base
SYN_WC_LIBS  := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                $(ELAB_LIBS)

ORFS := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
    KIN_TOP=$(SYN_TOP) KIN_FILELIST=$(SYN_FILELIST) KIN_FLAGS='$(SYN_FLAGS)' KIN_KEEP='$(SYN_KEEP)'

# Blocks of make synth alone, one entry each as NAME:TOP, with the block's
# further options in SYN_OPTIONS_<NAME>. Together they hold every register and
# gate of the full-size engine: kin_top, kin_ingress, kin_store, kin_reduce and
# kin_egress only connect their blocks, kin_store holds the crossbar and eight
# identical banks, and kin_reduce the scheduler, the sequencer and the
# datapath. The three wrappers of syn/bound time the paths with logic on both
# sides of a block boundary. SYN_JOBS entries run at once, each under a lock
# of its own, the longest first.
SYN_BLOCKS := \
    xbar:kin_xbar \
    datapath:kin_datapath \
    sequencer:kin_sequencer \
    bound_ingress_xbar:kin_bound_ingress_xbar \
    ingress:kin_ingress \
    slot_alloc:kin_slot_alloc \
    chunk_control:kin_chunk_control \
    bound_alloc_track:kin_bound_alloc_track \
    egress:kin_egress \
    bound_bank:kin_bound_bank \
    scheduler:kin_scheduler \
    bank:kin_bank \
    gct:kin_gct \
    csr:kin_csr
SYN_JOBS := 3
SYN_OPTIONS_datapath := SYN_KEEP=kin_lane_op:FORMATS,WIDENED,CUTS
SYN_OPTIONS_bound_ingress_xbar := SYN_FILELIST=syn/bound/bound.f \
    SYN_CROSS='*grant*,*land_grant* *wr_valid*'
SYN_OPTIONS_bound_alloc_track := SYN_FILELIST=syn/bound/bound.f \
    SYN_CROSS='*charge_ok*,*acct_done*,*acct_zero*,*return_ready* *charge_valid*,*return_valid*,*acct_valid*'
SYN_OPTIONS_bound_bank := SYN_FILELIST=syn/bound/bound.f \
    SYN_CROSS='*bank_valid*,*land_valid* *bank_pop*,*land_pop*'
SYN_NAMES  := $(foreach entry,$(SYN_BLOCKS),$(firstword $(subst :, ,$(entry))))

define syn_block_rule
.PHONY: synth-block-$(1)
synth-block-$(1):
	@$$(MAKE) --no-print-directory synth SYN_NAME=$(1) SYN_TOP=$(2) SYN_LOCK=$$(SYN_LOCK).$(1) \
	   $$(SYN_OPTIONS_$(1)) || echo $(1) >> $$(BUILD)/syn/failed.txt
endef
$(foreach entry,$(SYN_BLOCKS),$(eval $(call syn_block_rule,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))))))

.PHONY: synth-blocks
synth-blocks: $(addprefix synth-block-,$(SYN_NAMES))

ifeq ($(SYN_TOP),)
synth:
	@mkdir -p $(BUILD)/syn; rm -f $(BUILD)/syn/failed.txt; \
	 $(MAKE) --no-print-directory -j$(SYN_JOBS) -Otarget synth-blocks; \
	 if [ -s $(BUILD)/syn/failed.txt ]; then \
	   echo "synth: failed: $$(sort $(BUILD)/syn/failed.txt | tr '\n' ' ')"; exit 1; \
	 fi; \
	 echo "synth: $(words $(SYN_BLOCKS)) blocks synthesized and timed clean"
else
synth:
	@[ -f $(SYN_FILELIST) ] || { echo "synth: $(SYN_FILELIST) not found"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth $(SYN_NAME): waiting for $(SYN_LOCK)"; \
	 start=$$(date +%s); \
	 (cd $(SYN_WORK) && TMPDIR=/tmp flock $(SYN_LOCK) $(CURDIR)/syn/pnr_guard.sh $(SYN_MEMORY) \
	   --seconds $(SYN_SECONDS) $(ORFS) synth) > $(SYN_WORK)/synth.log 2>&1; status=$$?; \
	 if [ $$status -ne 0 ]; then \
	   tail -n 30 $(SYN_WORK)/synth.log; \
	   case $$status in \
	     3) echo "synth $(SYN_NAME): stopped above $(SYN_MEMORY) MB" ;; \
	     4) echo "synth $(SYN_NAME): stopped after $(SYN_SECONDS) s" ;; \
	     *) echo "synth: flow failed, see $(SYN_WORK)/synth.log" ;; \
	   esac; exit 1; \
	 fi; \
	 report=$(SYN_REPORTS)/timing.rpt; rm -f $$report; \
	 if ! KIN_LIBS='$(SYN_WC_LIBS)' KIN_BC_LIBS='$(PNR_BC_LIBS)' KIN_ODB=$(SYN_RESULTS)/1_synth.odb KIN_SDC=$(SYN_RESULTS)/1_synth.sdc \
	      KIN_REPORT=$$report KIN_STAGES='$(SYN_STAGES)' KIN_CROSS='$(SYN_CROSS)' PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	      flock $(SYN_LOCK) openroad -no_init -exit syn/time.tcl > $(SYN_WORK)/time.log 2>&1; then \
	   tail -n 30 $(SYN_WORK)/time.log; echo "synth: timing failed, see $(SYN_WORK)/time.log"; exit 1; \
	 fi; \
	 syn/summary.sh $(SYN_TOP) $(SYN_REPORTS)/synth_stat.txt $$report; status=$$?; \
	 echo "synth $(SYN_NAME): before placement, $$(( $$(date +%s) - start )) s," \
	      "flow $$(grep -m1 -o 'peak [0-9]* MB in [0-9]* s' $(SYN_WORK)/synth.log), paths in $$report"; \
	 case $$status in \
	   0) ;; \
	   2) echo "synth $(SYN_NAME): negative setup slack"; exit 1 ;; \
	   *) echo "synth: report of $(SYN_NAME) incomplete"; exit 1 ;; \
	 esac
endif

# Gate-level reset check: the netlist of make synth starts from X in Icarus,
# is held in reset with idle requests and unknown data, and every control
# output of the block must be known in each of the cycles after reset.
SYN_STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SYN_CELLS_V := $(SYN_STDCELL)/asap7sc7p5t_AO_RVT_TT_201020.v \
               $(SYN_STDCELL)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
               $(SYN_STDCELL)/asap7sc7p5t_OA_RVT_TT_201020.v \
               $(SYN_STDCELL)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
               $(SYN_STDCELL)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
SYN_MACRO_V := dv/unit/common/fakeregfile_128x64.sv dv/unit/common/fakeram7_64x21.sv
SYN_GATE_PKG := rtl/kin_pkg.sv rtl/egress/kin_egress_pkg.sv

.PHONY: synth-reset
synth-reset:
	@bench=syn/gate/tb_reset_$(SYN_TOP).sv; netlist=$(SYN_RESULTS)/1_2_yosys.v; \
	 [ -f $$bench ] || { echo "synth-reset: no gate-level reset bench for $(SYN_TOP)"; exit 1; }; \
	 [ -f $$netlist ] || { echo "synth-reset: $$netlist missing, run make synth first"; exit 1; }; \
	 mkdir -p $(SYN_WORK)/gate; \
	 if ! iverilog -g2012 -o $(SYN_WORK)/gate/reset.vvp -s tb_reset_$(SYN_TOP) $(SYN_GATE_PKG) $$bench \
	      $$netlist $(SYN_CELLS_V) $(SYN_MACRO_V) > $(SYN_WORK)/gate/compile.log 2>&1; then \
	   tail -n 20 $(SYN_WORK)/gate/compile.log; echo "synth-reset: compile failed"; exit 1; \
	 fi; \
	 vvp -n $(SYN_WORK)/gate/reset.vvp > $(SYN_WORK)/gate/reset.log 2>&1; \
	 if ! grep -q "^PASS" $(SYN_WORK)/gate/reset.log || grep -q "FATAL\|^FAIL\|^ERROR" $(SYN_WORK)/gate/reset.log; then \
	   tail -n 20 $(SYN_WORK)/gate/reset.log; echo "synth-reset $(SYN_NAME): FAILED"; exit 1; \
	 fi; \
	 echo "synth-reset $(SYN_NAME): $$(grep -m1 '^PASS' $(SYN_WORK)/gate/reset.log)"

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Each entry of FORMAL_PROOFS is FILE.TASK, a task of formal/FILE.sby, which
# SymbiYosys runs at a small size on the RTL read as for synthesis. The
# properties are concurrent assertions in formal/bind, and the same files are
# bound into the Verilator runs of FORMAL_SIMS. A failing or undecided proof,
# an unreached cover, a failing run or a missing tool fails the target, except
# for a proof listed with its reason in formal/known_failures.txt.
FORMAL_TIMEOUT ?= 300
FORMAL_DIR     := $(abspath $(BUILD))/formal

# Longest first, as measured in CI, so that a parallel make ends on short tasks
FORMAL_PROOFS := \
    kin_bank_alloc.bmc_slots kin_ingress_port.cover kin_bank_alloc.prove_counts_16 \
    kin_bank_alloc.bmc_counts kin_egress_port.cover kin_egress_port.prove kin_bank_alloc.cover \
    kin_bank_alloc.prove_slots_32 kin_bypass_fifo.prove_depth3 kin_rr_arb2.cover_4x2 \
    kin_rr_arb2.prove_4x2 kin_rr_arb.prove_n5 kin_bank_alloc.prove_slots_16 kin_fifo.prove_depth3 \
    kin_ingress_port.prove kin_ingress_buffer.prove_depth4 kin_ingress_buffer.prove_depth3 \
    kin_rr_arb2.prove_2x2 kin_bypass_fifo.cover_depth3 kin_rr_arb.cover_n5 kin_bypass_fifo.prove_depth2 \
    kin_fifo.prove_depth4 kin_fifo.prove_depth1 kin_fifo.cover_depth4 kin_ingress_buffer.cover_depth4 \
    kin_rr_arb.prove_n4

# Runs with the bound properties. The unit tests among them are the ordinary
# test runs, whose builds carry the properties (Unit builds above), except for
# those of FORMAL_OWN_BUILD, and the bypass FIFO runs in a harness of
# formal/sim.
FORMAL_SIMS := common_fifo common_fifo_depth1 common_fifo_depth32 common_rr_arb common_rr_arb_16 \
               common_rr_arb2 common_rr_arb2_full ingress_buffer ingress_buffer_16 formal_bypass_fifo \
               ingress_port egress_unit egress_random store_bank
FORMAL_HARNESSES := $(filter-out $(TEST_NAMES),$(FORMAL_SIMS)) $(FORMAL_OWN_BUILD)
formal_sim_status = $(if $(filter $1,$(FORMAL_HARNESSES)),$(FORMAL_DIR)/sim/$1/status,$(BUILD)/test/$1/status)

formal_bypass_fifo_TOP       := tb_kin_bypass_fifo
formal_bypass_fifo_FILELISTS := rtl/common/common.f
formal_bypass_fifo_SOURCES   := rtl/reduce/kin_bypass_fifo.sv formal/sim/tb_kin_bypass_fifo.sv
formal_bypass_fifo_SEED      := 71

.PHONY: formal formal-proofs
formal: formal-proofs $(foreach name,$(FORMAL_SIMS),$(call formal_sim_status,$(name)))
	@formal/summary.sh $(FORMAL_DIR) formal/known_failures.txt $(FORMAL_PROOFS) -- \
	  $(foreach name,$(FORMAL_SIMS),$(name)=$(call formal_sim_status,$(name)))

formal-proofs: $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/proof/$(proof).status)

$(FORMAL_DIR)/proof/%.status: FORCE
	@formal/prove.sh formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) $(FORMAL_DIR)/proof/$* \
	  $(FORMAL_TIMEOUT)

# Builds of their own, which add their bound files
define formal_sim_rule
$(FORMAL_DIR)/sim/$(1)/status: FORCE
	@$(call build_env,$(1)) CCACHE_DIR=$(BUILD)/test/ccache \
	  scripts/run_test.sh build $(FORMAL_DIR)/sim/build/$(1) $(call build_args,$(1)) $(formal_binds_$(1))
	@scripts/run_test.sh run $$(@D) $(FORMAL_DIR)/sim/build/$(1) $($(1)_SEED) $(TEST_TIMEOUT) $($(1)_PLUSARGS)
endef

$(foreach name,$(FORMAL_HARNESSES),$(eval $(call formal_sim_rule,$(name))))

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Line and branch coverage of the RTL from the unit test runs, whose builds
# carry Verilator's --coverage-line (Unit builds above), merged by
# verilator_coverage and reported per RTL folder by formal/coverage/report.py
# against the exclusions of formal/coverage/exclusions.txt. The same report
# reads the cover points of the test plan (formal/coverage/cover_points.txt)
# from the logs of the ordinary test runs. The target fails below 90% of line
# or branch points, on a folder or a file with always blocks without points,
# on a cover point not reached and on a run that does not pass, unless the run
# is listed in the known failures.
COVERAGE_DIR    := $(abspath $(BUILD))/coverage
COVERAGE_POINTS := formal/coverage/cover_points.txt

# Reduced builds of the reduction block
# ---------------------------------------
# The full-size tests of the block (reduce_control, datapath, datapath_combiner)
# hold 1,088 lane operators each and would need build slots. cov_reduce_control
# is reduce_control with an INT32 stand-in for the lane operator, which keeps
# the scheduler, sequencer, unpack, tree, pack and combiner real.
# cov_datapath_quarter runs the datapath and the combiner at BEAT_W = 256 on
# the low quarter of the softfloat and ml-dtypes vectors, and gives the lane
# operator's own points. These builds and the coverage builds of
# COVERAGE_APART_TOPS leave assertions out, because the coverage loops let
# immediate assertions see unsettled values, so they pass or fail on the
# testbenches' own checks. The tests of the same testbenches keep their
# assertions in their own builds.
COVERAGE_REDUCED := cov_reduce_control cov_datapath_quarter
COVERAGE_VFLAGS  := $(UNIT_COVERAGE_VFLAGS) --no-assert

cov_reduce_control_TOP         := tb_kin_reduce
cov_reduce_control_FILELISTS   := formal/coverage/reduce_control.f
cov_reduce_control_SOURCES     := dv/unit/reduce/tb_kin_reduce.sv
cov_reduce_control_PLUSARGS    := $(reduce_control_PLUSARGS)
cov_reduce_control_SEED        := $(reduce_control_SEED)
cov_datapath_quarter_TOP       := tb_kin_datapath_quarter
cov_datapath_quarter_FILELISTS := $(DATAPATH_TB)/tb_datapath.f
cov_datapath_quarter_SOURCES   := formal/coverage/tb_kin_datapath_quarter.sv
cov_datapath_quarter_PLUSARGS  := +vectors=$(DATAPATH_VECTORS)
cov_datapath_quarter_SEED      := 31
$(foreach name,$(COVERAGE_REDUCED),$(eval $(name)_KEY := \
  $(shell printf '%s' '$($(name)_TOP)|$($(name)_FILELISTS)|$($(name)_SOURCES)|cov' | md5sum | cut -c1-12)))

COVERAGE_UNIT     := $(foreach name,$(filter-out $(MEASURE_TESTS),$(TEST_NAMES)),\
                       $(if $(call is_top_level,$(name)),,$(if $(call has_coverage,$(name)),$(name))))
COVERAGE_SEPARATE := $(foreach name,$(filter-out $(MEASURE_TESTS),$(TEST_NAMES)),\
                       $(if $(filter $($(name)_TOP),$(COVERAGE_APART_TOPS)),$(name))) $(COVERAGE_REDUCED)
COVERAGE_TESTS    := $(COVERAGE_UNIT) $(COVERAGE_SEPARATE)
coverage_dir       = $(if $(filter $1,$(COVERAGE_SEPARATE)),$(COVERAGE_DIR)/run/$1,$(BUILD)/test/$1)

# Tests whose ordinary runs print the cover points of the test plan
COVERAGE_COVER_TESTS := $(sort $(shell awk -F'\t' '!/^\#/ && NF >= 4 {print $$2}' $(COVERAGE_POINTS) 2> /dev/null))

.PHONY: coverage coverage-runs coverage-report
coverage: coverage-runs $(foreach name,$(COVERAGE_COVER_TESTS),$(BUILD)/test/$(name)/status)
	@$(MAKE) --no-print-directory coverage-report

# The coverage runs alone, without the report and the test runs that give the
# cover points
coverage-runs: $(foreach name,$(COVERAGE_TESTS),$(call coverage_dir,$(name))/status)

# The report alone, from the run data already in COVERAGE_DIR and BUILD/test
coverage-report:
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@mkdir -p $(COVERAGE_DIR); failed=0; data=""; \
	 for entry in $(foreach name,$(COVERAGE_TESTS),$(name):$(call coverage_dir,$(name))); do \
	   name=$${entry%%:*}; folder=$${entry#*:}; \
	   status=$$(cat $$folder/status 2> /dev/null || echo "FAIL no status written"); \
	   if [ -f $$folder/coverage.dat ]; then \
	     data="$$data $$folder/coverage.dat"; \
	   else \
	     echo "coverage: $$name wrote no coverage data ($$status)"; \
	   fi; \
	   [ "$$status" = PASS ] && continue; \
	   if grep -q "^$$name[[:space:]]" $(KNOWN_FAILURES); then \
	     echo "coverage: $$name did not pass ($$status), a listed known failure, its data is counted if written"; \
	   else \
	     echo "coverage: $$name did not pass ($$status)"; failed=1; \
	   fi; \
	 done; \
	 [ -n "$$data" ] || { echo "coverage: no coverage data"; exit 1; }; \
	 verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data > $(COVERAGE_DIR)/merge.log 2>&1 || \
	   { cat $(COVERAGE_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
	 rm -rf $(COVERAGE_DIR)/annotated; \
	 verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null 2>&1; \
	 $(PYTHON) formal/coverage/report.py $(COVERAGE_DIR)/merged.dat formal/coverage/exclusions.txt \
	   --missed $(COVERAGE_DIR)/missed.txt --points $(COVERAGE_POINTS) --logs $(abspath $(BUILD))/test \
	   --known $(KNOWN_FAILURES) || failed=1; \
	 echo "coverage: $(words $(COVERAGE_TESTS)) coverage runs, missed points in $(COVERAGE_DIR)/missed.txt," \
	      "annotated sources in $(COVERAGE_DIR)/annotated"; \
	 exit $$failed

# Builds of their own for the reduced tests and for the tests of
# COVERAGE_APART_TOPS. None of them takes a build slot, because none is full
# size.
define coverage_build_rule
$(COVERAGE_DIR)/build/$($(1)_KEY)/status: FORCE
	@VERILATOR=$(VERILATOR) KIN_LARGE=0 CCACHE_DIR=$(BUILD)/test/ccache \
	  scripts/run_test.sh build $$(@D) $($(1)_TOP) $(TEST_VFLAGS) $(UNIT_OPT_VFLAGS) \
	  --build-jobs $(TEST_BUILD_JOBS) $($(1)_VFLAGS) $(addprefix -f ,$($(1)_FILELISTS)) $($(1)_SOURCES) \
	  $(COVERAGE_VFLAGS)
endef

$(foreach name,$(COVERAGE_SEPARATE),$(if $(COVERAGE_BUILT_$($(name)_KEY)),,\
  $(eval COVERAGE_BUILT_$($(name)_KEY) := 1)$(eval $(call coverage_build_rule,$(name)))))

define coverage_run_rule
$(COVERAGE_DIR)/run/$(1)/status: $(COVERAGE_DIR)/build/$($(1)_KEY)/status
	@scripts/run_test.sh run $$(@D) $(COVERAGE_DIR)/build/$($(1)_KEY) $($(1)_SEED) $(TEST_TIMEOUT) \
	  $($(1)_PLUSARGS)
endef

$(foreach name,$(COVERAGE_SEPARATE),$(eval $(call coverage_run_rule,$(name))))

$(COVERAGE_DIR)/run/cov_datapath_quarter/status: $(DATAPATH_VECTORS)/counts.hex

# -----------------------------------------------------------------------------
# Place and route with the stock OpenROAD flow
# -----------------------------------------------------------------------------
# make pnr PNR_TOP=<block> takes one block from syn/config.mk and
# syn/constraint.sdc through the flow to its routed and extracted layout, and
# make pnr alone runs every entry of PNR_BLOCKS. syn/pnr_report.tcl times the
# layout at the slow and fast corners and counts the routed nets, and
# syn/pnr_summary.sh fails the run on a missing figure, an unrouted net, a
# router violation or a negative setup or hold slack. Each run holds the
# machine's place and route lock and is stopped above PNR_MEMORY megabytes.
PNR_TOP      ?=
PNR_FILELIST ?= rtl/kin_top.f
PNR_FLAGS    ?=
PNR_NAME     ?= $(PNR_TOP)
PNR_CORES    ?= 2
# A layout run may take 9 GB of the 24 GB machine, which leaves room for two
# full-size test builds and a synthesis run beside it
PNR_MEMORY   ?= 9000
PNR_WORK     := $(BUILD)/pnr/$(PNR_NAME)
PNR_RESULTS  := $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_LOGS     := $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base
PNR_BC_LIBS  := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
                $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
                $(ELAB_LIBS)

# Blocks of make pnr, one entry each as NAME:TOP or NAME:TOP:FLAGS, where
# FLAGS is a comma-separated list of -G options, small to large. A unit under
# 40,000 cells is an entry at its engine parameters, and a larger one is
# covered by its sub-units and, where a parameter allows, by a reduced size.
PNR_BLOCKS := \
    kin_bank_quarter:kin_bank_quarter \
    kin_rr_arb_2:kin_rr_arb:-GN=2 \
    kin_ffs_8:kin_ffs:-GN=8 \
    kin_rr_arb:kin_rr_arb:-GN=5 \
    kin_fifo_8x2:kin_fifo:-GWIDTH=8,-GDEPTH=2 \
    kin_ffs_51:kin_ffs:-GN=51 \
    kin_rr_arb_16:kin_rr_arb:-GN=16 \
    kin_rr_arb_19:kin_rr_arb:-GN=19 \
    kin_sched_pair:kin_sched_pair:-GN=88 \
    kin_csr_axil:kin_csr_axil \
    kin_bank_credit:kin_bank_credit \
    kin_fifo:kin_fifo:-GWIDTH=16,-GDEPTH=5 \
    kin_bypass_fifo_27x4:kin_bypass_fifo:-GWIDTH=27,-GDEPTH=4 \
    kin_bypass_fifo_46x4:kin_bypass_fifo:-GWIDTH=46,-GDEPTH=4 \
    kin_fifo_13x16:kin_fifo:-GWIDTH=13,-GDEPTH=16 \
    kin_bank_commit:kin_bank_commit \
    kin_bank_walker:kin_bank_walker \
    kin_lane_op_fp8_widened:kin_lane_op:-GFORMATS=24,-GWIDENED=1 \
    kin_tracker_free:kin_tracker_free \
    kin_rr_arb2:kin_rr_arb2:-GBLOCKS=32,-GPER_BLOCK=32 \
    kin_lane_op_narrow_widened:kin_lane_op:-GFORMATS=30,-GWIDENED=1 \
    kin_fifo_46x8:kin_fifo:-GWIDTH=46,-GDEPTH=8 \
    kin_lane_op_fp8:kin_lane_op:-GFORMATS=24 \
    kin_lane_op_narrow:kin_lane_op:-GFORMATS=30 \
    kin_bank_rowctl:kin_bank_rowctl \
    kin_lane_op_all_widened:kin_lane_op:-GFORMATS=63,-GWIDENED=1 \
    kin_slot_lane_acct_0:kin_slot_lane_acct:-GTAKEN=0 \
    kin_lane_op_all:kin_lane_op:-GFORMATS=63 \
    kin_slot_claims:kin_slot_claims \
    kin_slot_lane_acct_1:kin_slot_lane_acct:-GTAKEN=1 \
    kin_rep_queue:kin_rep_queue \
    kin_slot_totals:kin_slot_totals \
    kin_bank_table:kin_bank_table \
    kin_release_queue:kin_release_queue \
    kin_fifo_291x3:kin_fifo:-GWIDTH=291,-GDEPTH=3 \
    kin_slot_event_acct_3:kin_slot_event_acct:-GOWN=3 \
    kin_slot_event_acct_2:kin_slot_event_acct:-GOWN=2 \
    kin_fifo_13x64:kin_fifo:-GWIDTH=13,-GDEPTH=64 \
    kin_csr_errlog:kin_csr_errlog \
    kin_sched_slice:kin_sched_slice \
    kin_rep_prep_0:kin_rep_prep:-GLANE=0 \
    kin_rep_prep_1:kin_rep_prep:-GLANE=1 \
    kin_ram_1r1w_8192x47:kin_ram_1r1w:-GDEPTH=8192,-GWIDTH=47 \
    kin_slot_maint:kin_slot_maint \
    kin_resend_delay:kin_resend_delay \
    kin_bank_alloc:kin_bank_alloc \
    kin_xbar_select:kin_xbar_select \
    kin_ingress_buffer:kin_ingress_buffer:-GWIDTH=1155,-GDEPTH=32,-GRAM_DEPTH=32 \
    kin_rep_emit_1:kin_rep_emit:-GLANE=1 \
    kin_rep_emit_0:kin_rep_emit:-GLANE=0 \
    kin_fifo_294x10:kin_fifo:-GWIDTH=294,-GDEPTH=10 \
    kin_tracker_lane:kin_tracker_lane \
    kin_fifo_1066x3:kin_fifo:-GWIDTH=1066,-GDEPTH=3 \
    kin_bank_land:kin_bank_land \
    kin_slot_ram:kin_slot_ram:-GCOUNTERS=4,-GBANKS=8,-GCOPIES=4,-GROWS=256,-GWIDTH=48 \
    kin_recovery:kin_recovery \
    kin_tracker_jobs:kin_tracker_jobs \
    kin_unpack:kin_unpack \
    kin_seq_writeback:kin_seq_writeback \
    kin_bypass_fifo_1042x4:kin_bypass_fifo:-GWIDTH=1042,-GDEPTH=4 \
    kin_ingress_vc_0_1:kin_ingress_vc:-GPORT=0,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_1_1:kin_ingress_vc:-GPORT=1,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_2_1:kin_ingress_vc:-GPORT=2,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_3_1:kin_ingress_vc:-GPORT=3,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_4_1:kin_ingress_vc:-GPORT=4,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_5_1:kin_ingress_vc:-GPORT=5,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_6_1:kin_ingress_vc:-GPORT=6,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_ingress_vc_7_1:kin_ingress_vc:-GPORT=7,-GVC=1,-GDEPTH=16,-GSLOTS=2 \
    kin_pack_512:kin_pack:-GBEAT_W=512,-GTAG_W=49 \
    kin_egress_port:kin_egress_port \
    kin_egress_port_1:kin_egress_port:-GPORT=1 \
    kin_egress_port_2:kin_egress_port:-GPORT=2 \
    kin_egress_port_3:kin_egress_port:-GPORT=3 \
    kin_egress_port_4:kin_egress_port:-GPORT=4 \
    kin_egress_port_5:kin_egress_port:-GPORT=5 \
    kin_egress_port_6:kin_egress_port:-GPORT=6 \
    kin_egress_port_7:kin_egress_port:-GPORT=7 \
    kin_bank_read:kin_bank_read:-GCHAINS=4,-GDEPTH=4,-GMETA_W=2 \
    kin_gct:kin_gct \
    kin_ingress_vc_0_0:kin_ingress_vc:-GPORT=0,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_1_0:kin_ingress_vc:-GPORT=1,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_2_0:kin_ingress_vc:-GPORT=2,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_3_0:kin_ingress_vc:-GPORT=3,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_4_0:kin_ingress_vc:-GPORT=4,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_5_0:kin_ingress_vc:-GPORT=5,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_6_0:kin_ingress_vc:-GPORT=6,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_ingress_vc_7_0:kin_ingress_vc:-GPORT=7,-GVC=0,-GDEPTH=32,-GSLOTS=8 \
    kin_bank_rlane_1:kin_bank_rlane:-GLANE=1 \
    kin_bank_rlane_0:kin_bank_rlane:-GLANE=0 \
    kin_xbar_stage_460:kin_xbar_stage:-GWIDTH=460,-GPUSHES=3,-GCOLUMNS=4,-GCOL_DEPTH=32,-GHEAD=8 \
    kin_combiner_64:kin_combiner:-GBEAT_W=64,-GTAG_W=49 \
    kin_admission_4:kin_admission:-GP=4,-GV=2 \
    kin_sched_pending_48:kin_sched_pending:-GSLOTS=48 \
    kin_bank_write:kin_bank_write

# Gate-level runs on the routed netlist, as NAME:BENCH:MODULE. A reset bench
# starts the netlist from X and needs every control output known after reset,
# and a unit testbench runs as it does on the RTL.
PNR_GATE := \
    kin_fifo:syn/gate/tb_reset_kin_fifo.sv:tb_reset_kin_fifo \
    kin_fifo:dv/unit/common/tb_kin_fifo.sv:tb_kin_fifo \
    kin_rr_arb:dv/unit/common/tb_kin_rr_arb.sv:tb_kin_rr_arb \
    kin_egress_port:syn/gate/tb_reset_kin_egress_port.sv:tb_reset_kin_egress_port

# The flow runs on jemalloc where it is installed, because the C library's
# allocator slowed the router two to four times. On the egress port it took
# 40 minutes for pin access and 27 for the first fifth of the first pass,
# against 19 and 7 minutes with jemalloc.
PNR_MALLOC   ?= $(wildcard /usr/lib/x86_64-linux-gnu/libjemalloc.so.2)

# Macro models for the gate-level runs
PNR_MACRO_V := $(SYN_MACRO_V) dv/unit/reduce/fakeregfile_32x46.sv

ORFS_PNR := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp $(if $(PNR_MALLOC),LD_PRELOAD=$(PNR_MALLOC)) \
    make -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
    KIN_TOP=$(PNR_TOP) KIN_FILELIST=$(PNR_FILELIST) KIN_FLAGS='$(PNR_FLAGS)'

# make pnr alone runs PNR_JOBS entries at once, each under a lock of its own
PNR_JOBS := 2
PNR_LOCK ?= /tmp/kin_pnr.lock
PNR_NAMES := $(foreach entry,$(PNR_BLOCKS),$(firstword $(subst :, ,$(entry))))

define pnr_block_rule
.PHONY: pnr-entry-$(1)
pnr-entry-$(1):
	@$$(MAKE) --no-print-directory pnr PNR_NAME=$(1) PNR_TOP=$(2) PNR_FLAGS="$(subst $(comma), ,$(3))" \
	   PNR_LOCK=$$(PNR_LOCK).$(1) || echo $(1) >> $$(BUILD)/pnr/failed.txt
endef
$(foreach entry,$(PNR_BLOCKS),$(eval $(call pnr_block_rule,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),$(word 3,$(subst :, ,$(entry))))))

.PHONY: pnr-blocks pnr-block pnr-gate
pnr-blocks: $(addprefix pnr-entry-,$(PNR_NAMES))

ifeq ($(PNR_TOP),)
pnr:
	@mkdir -p $(BUILD)/pnr; rm -f $(BUILD)/pnr/failed.txt; \
	 $(MAKE) --no-print-directory -j$(PNR_JOBS) -Otarget pnr-blocks; \
	 if [ -s $(BUILD)/pnr/failed.txt ]; then \
	   echo "pnr: failed: $$(sort $(BUILD)/pnr/failed.txt | tr '\n' ' ')"; exit 1; \
	 fi; \
	 echo "pnr: $(words $(PNR_BLOCKS)) blocks routed and timed clean"
else
pnr: pnr-block
	@$(MAKE) --no-print-directory pnr-gate
endif

pnr-block:
	@[ -f $(PNR_FILELIST) ] || { echo "pnr: $(PNR_FILELIST) not found"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/pnr.rpt; \
	 if [ -s $(PNR_WORK)/time.txt ] && $(ORFS_PNR) -q -C $(PNR_WORK) $(PNR_LOGS)/6_report.log > /dev/null 2>&1; then \
	   echo "pnr $(PNR_NAME): layout up to date, run time from its own run"; status=0; \
	 else \
	   rm -f $(PNR_WORK)/time.txt; \
	   echo "pnr $(PNR_NAME): waiting for $(PNR_LOCK)"; \
	   flock $(PNR_LOCK) syn/pnr_guard.sh $(PNR_MEMORY) /usr/bin/time -v -o $(PNR_WORK)/time.txt \
	     $(ORFS_PNR) -C $(PNR_WORK) $(PNR_LOGS)/6_report.log \
	     > $(PNR_WORK)/flow.log 2>&1; status=$$?; \
	 fi; \
	 if [ $$status -eq 3 ]; then \
	   tail -n 5 $(PNR_WORK)/flow.log; echo "pnr $(PNR_NAME): stopped above $(PNR_MEMORY) MB"; exit 1; \
	 elif [ $$status -ne 0 ]; then \
	   tail -n 30 $(PNR_WORK)/flow.log; echo "pnr $(PNR_NAME): flow failed, see $(PNR_WORK)/flow.log"; exit 1; \
	 fi; \
	 if ! KIN_WC_LIBS='$(SYN_WC_LIBS)' KIN_BC_LIBS='$(PNR_BC_LIBS)' KIN_ODB=$(PNR_RESULTS)/6_final.odb \
	      KIN_SDC=$(PNR_RESULTS)/5_route.sdc KIN_SPEF=$(PNR_RESULTS)/6_final.spef \
	      KIN_REPORT=$(PNR_WORK)/pnr.rpt openroad -no_init -exit syn/pnr_report.tcl \
	      > $(PNR_WORK)/report.log 2>&1; then \
	   tail -n 30 $(PNR_WORK)/report.log; echo "pnr $(PNR_NAME): report failed, see $(PNR_WORK)/report.log"; exit 1; \
	 fi; \
	 syn/pnr_summary.sh $(PNR_NAME) $(PNR_WORK)/pnr.rpt $(PNR_LOGS)/5_2_route.json $(PNR_WORK)/time.txt \
	   $(PNR_LOGS); \
	 status=$$?; echo "pnr $(PNR_NAME): paths in $(PNR_WORK)/pnr.rpt"; \
	 case $$status in \
	   0) ;; \
	   2) echo "pnr $(PNR_NAME): FAILED"; exit 1 ;; \
	   *) echo "pnr $(PNR_NAME): report incomplete"; exit 1 ;; \
	 esac

# PNR_NETLIST can point the benches at a netlist written from an earlier step
# of a layout that did not finish.
PNR_NETLIST ?= $(PNR_RESULTS)/6_final.v

# A unit testbench sets the block's parameters, which the netlist no longer
# has. The netlist's copy for these runs therefore declares them, unused, with
# the values of the build, and the testbench is given the same values.
pnr-gate:
	@netlist=$(PNR_NETLIST); \
	 params=$$(echo '$(PNR_FLAGS)' | tr ' ' '\n' | sed -n 's/^-G//p'); \
	 for entry in $(filter $(PNR_NAME):%,$(PNR_GATE)); do \
	   bench=$$(echo $$entry | cut -d: -f2); module=$$(echo $$entry | cut -d: -f3); \
	   [ -f $$bench ] || { echo "pnr-gate: $$bench not found"; exit 1; }; \
	   [ -f $$netlist ] || { echo "pnr-gate: $$netlist missing"; exit 1; }; \
	   mkdir -p $(PNR_WORK)/gate; \
	   design=$$netlist; overrides=""; \
	   if [ "$${bench#dv/unit/}" != "$$bench" ]; then \
	     design=$(PNR_WORK)/gate/6_final_params.v; \
	     header=$$(for param in $$params; do printf 'parameter %s = %s, ' $${param%%=*} $${param#*=}; done); \
	     sed "s/^module $(PNR_TOP) *(/module $(PNR_TOP) #($${header%, }) (/" $$netlist > $$design; \
	     grep -q "^module $(PNR_TOP) #(" $$design || { echo "pnr-gate: no module $(PNR_TOP) in $$netlist"; exit 1; }; \
	     overrides=$$(for param in $$params; do printf -- '-P%s.%s ' $$module $$param; done); \
	   fi; \
	   if ! iverilog -g2012 -o $(PNR_WORK)/gate/$$module.vvp -s $$module $$overrides $(SYN_GATE_PKG) \
	        $(SYN_CELLS_V) $(PNR_MACRO_V) $$design $$bench > $(PNR_WORK)/gate/$$module.compile.log 2>&1; then \
	     tail -n 20 $(PNR_WORK)/gate/$$module.compile.log; echo "pnr-gate $(PNR_NAME): $$module does not compile"; \
	     exit 1; \
	   fi; \
	   vvp -n $(PNR_WORK)/gate/$$module.vvp > $(PNR_WORK)/gate/$$module.log 2>&1; \
	   if ! grep -q "^PASS\|^TEST PASSED" $(PNR_WORK)/gate/$$module.log || \
	      grep -q "FATAL\|FAILED\|^FAIL\|^ERROR" $(PNR_WORK)/gate/$$module.log; then \
	     tail -n 20 $(PNR_WORK)/gate/$$module.log; echo "pnr-gate $(PNR_NAME): $$module FAILED"; exit 1; \
	   fi; \
	   echo "pnr-gate $(PNR_NAME): $$module on $$(basename $$netlist): $$(grep -m1 '^PASS\|^TEST PASSED' $(PNR_WORK)/gate/$$module.log)"; \
	 done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy of
# the repository and run against its test. A unit's rows run once its own
# tests pass. The unmutated results come from the test runs of the same make,
# and a survivor without a waiver, a build error or a time-out fails.
# MUTANT_SAMPLE=N runs N consecutive rows of each unit instead of all of them,
# starting at a row set by MUTANT_SEED, which defaults to the commit, so that
# successive commits take successive rows. The copies compile their C++ at
# MUTANT_OPT_FAST, because a mutant's build is most of its time and its run
# is short. The optimization level of the C++ does not change the simulated
# logic. The rows of unit top are run against top-level tests, so each copy
# takes a full-size build, and CI leaves them out.
MUTANT_UNITS    ?= common ingress track store reduce egress csr top
MUTANT_JOBS     ?= 3
MUTANT_TIMEOUT  ?= 2400
MUTANT_OPT_FAST ?= -O0
MUTANT_SAMPLE   ?=
MUTANT_SEED     ?= $(shell printf '%d' 0x$$(git rev-parse --short=7 HEAD 2> /dev/null || echo 0))
MUTANT_ROWS     := $(shell awk -F'\t' -v list=" $(MUTANT_UNITS) " -v sample="$(MUTANT_SAMPLE)" \
  -v seed="$(MUTANT_SEED)" '$$1 ~ /^m[0-9]/ && index(list, " " $$2 " ") { if (!($$2 in count)) unit[++units] = $$2; \
  row[$$2, ++count[$$2]] = $$1 ":" $$9 } END { for (u = 1; u <= units; u++) { n = count[unit[u]]; \
  take = (sample == "" || sample >= n) ? n : sample; first = (sample == "") ? 0 : seed % n; \
  for (k = 0; k < take; k++) print row[unit[u], (first + k) % n + 1] } }' dv/mutants/mutants.tsv 2> /dev/null)
MUTANT_IDS      := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(row))))
MUTANT_TESTS    := $(sort $(foreach row,$(MUTANT_ROWS),$(word 2,$(subst :, ,$(row)))))

mutants: $(foreach name,$(MUTANT_TESTS),$(BUILD)/test/$(name)/status)
	@[ -n "$(MUTANT_IDS)" ] || { echo "mutants: no rows of $(MUTANT_UNITS) in dv/mutants/mutants.tsv"; exit 1; }
	@$(if $(MUTANT_SAMPLE),echo "mutants: $(words $(MUTANT_IDS)) rows$(comma) $(MUTANT_SAMPLE) per unit from seed $(MUTANT_SEED):" \
	   "$(MUTANT_IDS)",true)
	@TEST_OPT_FAST=$(MUTANT_OPT_FAST) UNIT_OPT_FAST=$(MUTANT_OPT_FAST) LARGE_BUILD_SLOTS=$(LARGE_BUILD_SLOTS) \
	  scripts/mutants_run.sh --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --build-jobs $(TEST_BUILD_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --units "$(MUTANT_UNITS)" --baseline-dir $(BUILD)/test $(MUTANT_IDS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# make ci runs every check of CI in two streams. The engine's full-size build
# and the top-level tests are the longest chain, so they start at once with
# most of the machine. Lint, elaboration, the unit tests, the formal proofs,
# the coverage runs and a sample of the mutants run beside them at a lower
# priority and fill the cores the chain leaves idle. The coverage report and
# the summary of every test follow once both streams are done. The output of
# the top-level stream is printed when it ends, and each stream's wall-clock
# and CPU seconds are given, with the largest parts of the run.
CI_TOP_JOBS       ?= 7
CI_TOP_BUILD_JOBS ?= 6
CI_JOBS           ?= 6
CI_MUTANT_SAMPLE  ?= 1
CI_MUTANT_UNITS   ?= common ingress track store egress csr
CI_CHECKS         ?= lint elab test formal coverage-runs mutants

TOP_LEVEL_TESTS := $(foreach name,$(filter-out $(MEASURE_TESTS),$(TEST_NAMES)),\
                     $(if $(filter tb_kin_top,$($(name)_TOP)),$(name)))
UNIT_TESTS      := $(filter-out $(MEASURE_TESTS) $(TOP_LEVEL_TESTS),$(TEST_NAMES))

# The longest runs start first in each stream
CI_TOP_LONG   := top_charge_claim% top_skew_lag% top_skew% top_throughput% top_stress_% top_one_beat_rate% \
                 top_charge_return top_latency top_vectors top_loss_account_ci top_count_timeout
uniq           = $(if $1,$(firstword $1) $(call uniq,$(filter-out $(firstword $1),$1)))
long_first     = $(call uniq,$(foreach pattern,$1,$(filter $(pattern),$2)) $2)
CI_TOP_TESTS  := $(call long_first,$(CI_TOP_LONG),$(TOP_LEVEL_TESTS))
CI_UNIT_LONG  := store_traffic% common_ffs_wide datapath% reduce_control track_timeout_full% csr_random \
                 egress_random store_bank_long
CI_UNIT_TESTS := $(call long_first,$(CI_UNIT_LONG),$(UNIT_TESTS))

# The other stream starts its longest parts first, by their CPU seconds in CI:
# the engine's elaboration and lint, the builds named by CI_FIRST_BUILDS (each
# through one of its tests) and the formal proofs. make then fills the cores
# with the shorter parts in the order of CI_CHECKS.
CI_FIRST_BUILDS := reduce_control datapath datapath_combiner cov_reduce_control cov_datapath_quarter \
                   csr_registers store_traffic store_traffic_two_columns track_basic store_xbar_reset \
                   store_bank top_bfm_loopback egress_unit ingress_slot_alloc ingress_eight_ports
ci_build_status  = $(if $(filter $1,$(COVERAGE_REDUCED)),$(COVERAGE_DIR),$(BUILD)/test)/build/$($1_KEY)/status
CI_FIRST         := elab-kin_top lint-kin_top $(foreach name,$(CI_FIRST_BUILDS),$(call ci_build_status,$(name))) \
                    $(sort $(foreach name,$(filter-out $(COVERAGE_REDUCED),$(COVERAGE_SEPARATE)),\
                      $(COVERAGE_DIR)/build/$($(name)_KEY)/status)) \
                    $(foreach name,$(FORMAL_OWN_BUILD),$(FORMAL_DIR)/sim/$(name)/status) formal-proofs

.PHONY: ci ci-times
ci:
	@mkdir -p $(BUILD)/ci
	@start=$$(date +%s); failed=""; TIMEFORMAT='%R %U %S'; \
	 { time $(MAKE) --no-print-directory test TESTS="$(CI_TOP_TESTS)" JOBS=$(CI_TOP_JOBS) \
	     LARGE_BUILD_JOBS=$(CI_TOP_BUILD_JOBS) > $(BUILD)/ci/top.log 2>&1; } 2> $(BUILD)/ci/top.time & \
	 top=$$!; \
	 { time nice -n 10 $(MAKE) --no-print-directory -k $(CI_FIRST) $(CI_CHECKS) \
	     TESTS="$(CI_UNIT_TESTS)" JOBS=$(CI_JOBS) MUTANT_UNITS="$(CI_MUTANT_UNITS)" \
	     MUTANT_SAMPLE=$(CI_MUTANT_SAMPLE); } 2> $(BUILD)/ci/rest.time & \
	 rest=$$!; \
	 wait $$rest || failed="$$failed other-checks"; \
	 wait $$top || failed="$$failed top-level-tests"; \
	 cat $(BUILD)/ci/top.log; \
	 $(MAKE) --no-print-directory coverage-report || failed="$$failed coverage"; \
	 $(MAKE) --no-print-directory test-summary || failed="$$failed tests"; \
	 $(MAKE) --no-print-directory ci-times || failed="$$failed times"; \
	 for stream in top rest; do \
	   read -r wall user system < <(tail -n 1 $(BUILD)/ci/$$stream.time); \
	   case $$stream in top) label="engine build and top-level tests" ;; *) label="other checks" ;; esac; \
	   awk -v label="$$label" -v wall="$$wall" -v cpu="$$user + $$system" 'BEGIN { split(cpu, part, " [+] "); \
	     printf "ci: %s took %.0f s wall-clock and %.0f CPU seconds\n", label, wall, part[1] + part[2] }'; \
	 done; \
	 echo "ci: $$(( $$(date +%s) - start )) s in all"; \
	 if [ -n "$$failed" ]; then echo "ci: FAILED:$$failed"; exit 1; fi; \
	 echo "ci: every check passed"

# Totals of each kind of part and the ten largest parts of the last run
ci-times:
	@scripts/ci_times.sh $(abspath $(BUILD)) 10
