# Recipes that call the team's synthesis tool. Included by the top-level Makefile.

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW    := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACROS  := $(ASAP7_LIB_DIR)/fakeram7_64x256.lib \
                 $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
                 $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib

# elab: read the whole design and refuse latches, loops, undriven and multiply driven nets
elab:
	@set -e; for b in $(BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "elab: $$b"; \
	  gatesyn lint --top stn_top --rules chip --no-latches --check-all --empty-blackboxes \
	    -I rtl/include -f $(RTL_LIST) tools/macro_ports.v $$params; \
	done
	@set -e; for b in $(DM_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "elab: $$b"; \
	  gatesyn lint --top stn_dm_top --rules chip --no-latches --check-all --empty-blackboxes \
	    -I rtl/include -f $(DM_RTL_LIST) tools/macro_ports.v $$params; \
	done
	@set -e; for b in $(HDR_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "elab: $$b"; \
	  gatesyn lint --top stn_hdr_top --rules chip --no-latches --check-all --empty-blackboxes \
	    -I rtl/include -f $(HDR_RTL_LIST) tools/macro_ports.v $$params; \
	done
	@set -e; for b in $(LTM_BUILDS); do \
	  params=""; for p in $$(make -s --no-print-directory print-params B=$$b); do params="$$params -G $$p"; done; \
	  echo "elab: $$b"; \
	  gatesyn lint --top stn_ltm_top --rules chip --no-latches --check-all --empty-blackboxes \
	    -I rtl/include -f $(LTM_RTL_LIST) tools/macro_ports.v $$params; \
	done

# synth: the default build at the slow corner, 333 MHz
synth:
	@mkdir -p $(BUILD)/syn
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn STN_THREADS=$$(nproc) STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" \
	  gatesyn tools/synth.tcl > $(BUILD)/syn/synth.log 2>&1 || (tail -40 $(BUILD)/syn/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn

# synth-dm: the demosaic block's default build at the slow corner, 333 MHz
synth-dm:
	@mkdir -p $(BUILD)/syn-dm
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn-dm STN_TOP=stn_dm_top STN_THREADS=$$(nproc) \
	  STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" \
	  gatesyn tools/synth.tcl > $(BUILD)/syn-dm/synth.log 2>&1 || (tail -40 $(BUILD)/syn-dm/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn-dm

# synth-hdr: the HDR merge block's default build at the slow corner, 333 MHz
synth-hdr:
	@mkdir -p $(BUILD)/syn-hdr
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn-hdr STN_TOP=stn_hdr_top STN_THREADS=$$(nproc) \
	  STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" \
	  gatesyn tools/synth.tcl > $(BUILD)/syn-hdr/synth.log 2>&1 || (tail -40 $(BUILD)/syn-hdr/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn-hdr

# synth-ltm: the local tone mapper's default build at the slow corner, 333 MHz
synth-ltm:
	@mkdir -p $(BUILD)/syn-ltm
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn-ltm STN_TOP=stn_ltm_top STN_THREADS=$$(nproc) \
	  STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" \
	  gatesyn tools/synth.tcl > $(BUILD)/syn-ltm/synth.log 2>&1 || (tail -40 $(BUILD)/syn-ltm/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn-ltm

# LAYOUT
# PNR_DESIGN picks the top level (stn_top, stn_dm_top or stn_hdr_top) and PNR_LAYOUT a layout of
# it, with its parameter overrides. The sign-off layout is units, the default build with its units
# kept whole, so its synthesized netlist can be proved against the RTL unit by unit. Targets
# listed in PNR_CHECKS run on the layout's netlists after it.
PNR_DESIGN      ?= stn_top
PNR_LAYOUT      ?= units
PNR_P_default   :=
PNR_P_ppc2      := PIXELS_PER_CLOCK=2
PNR_P_ppc2_w512 := PIXELS_PER_CLOCK=2 MAX_WIDTH=512
PNR_P_units     :=
# Units kept whole through synthesis and layout, for the unit-by-unit equivalence proof. The
# pieces of stn_snr and the lanes of stn_tnr are kept too and come first, as each is proved
# before the module that holds it.
UNIT_PIECES     := stn_snr_tap stn_snr_norm stn_snr_pixel stn_tnr_lane
PNR_K_units     := $(UNIT_PIECES) stn_regs stn_ingress stn_band stn_me stn_snr stn_tnr stn_wr stn_refrd

# The demosaic's layouts, in build/pnr/dm-<layout>. The cells inside its rings and output stage
# and the pieces of the chroma filter are kept and proved ahead of the units that hold them.
DM_PNR_P_default := $(P_dm_default)
DM_PNR_P_ppc2    := $(P_dm_ppc2)
DM_PNR_P_units   := $(P_dm_default)
DM_UNIT_CELLS    := stn_ring_store stn_ring_sched stn_credit_fifo
DM_UNIT_PIECES   := stn_dm_chroma_tap stn_dm_chroma_norm stn_dm_chroma_pixel
DM_UNITS         := stn_dm_regs stn_ingress stn_ring stn_dm_green stn_dm_rb stn_dm_chroma stn_stream_out
DM_PNR_K_units   := $(DM_UNIT_CELLS) $(DM_UNIT_PIECES) $(DM_UNITS)

# The HDR merge's layouts, in build/pnr/hdr-<layout>. HDR_PNR_K_units is both the keep list and
# the proof order. Besides the cells of the ring and the output stage, the reciprocal and ratio
# cells of the motion quads and the merge lanes are kept, because their products are what kept
# the proofs of stn_tnr and of the motion unit's mutants from finishing in one piece.
HDR_PNR_P_default := $(P_hdr_default)
HDR_PNR_P_ppc2    := $(P_hdr_ppc2)
HDR_PNR_P_units   := $(P_hdr_default)
HDR_UNIT_CELLS    := stn_ring_store stn_ring_sched stn_credit_fifo stn_recip stn_ratio
HDR_UNIT_PIECES   := stn_hdr_merge_lane
HDR_UNITS         := stn_hdr_regs stn_ingress stn_hdr_ring stn_hdr_motion stn_hdr_merge stn_stream_out
HDR_PNR_K_units   := $(HDR_UNIT_CELLS) $(HDR_UNIT_PIECES) $(HDR_UNITS)

ifeq ($(PNR_DESIGN),stn_top)
PNR_PARAMS      ?= $(PNR_P_$(PNR_LAYOUT))
PNR_KEEP        ?= $(PNR_K_$(PNR_LAYOUT))
PNR_DIR         := $(BUILD)/pnr/$(PNR_LAYOUT)
PNR_NAME        := $(PNR_LAYOUT)
PNR_GLS         := gls xstart
else ifeq ($(PNR_DESIGN),stn_dm_top)
PNR_PARAMS      ?= $(DM_PNR_P_$(PNR_LAYOUT))
PNR_KEEP        ?= $(DM_PNR_K_$(PNR_LAYOUT))
PNR_DIR         := $(BUILD)/pnr/dm-$(PNR_LAYOUT)
PNR_NAME        := dm-$(PNR_LAYOUT)
PNR_GLS         := gls-dm xstart-dm
else ifeq ($(PNR_DESIGN),stn_hdr_top)
PNR_PARAMS      ?= $(HDR_PNR_P_$(PNR_LAYOUT))
PNR_KEEP        ?= $(HDR_PNR_K_$(PNR_LAYOUT))
PNR_DIR         := $(BUILD)/pnr/hdr-$(PNR_LAYOUT)
PNR_NAME        := hdr-$(PNR_LAYOUT)
PNR_GLS         := gls-hdr xstart-hdr
else
$(error PNR_DESIGN is stn_top, stn_dm_top or stn_hdr_top, not $(PNR_DESIGN))
endif
PNR_CHECKS      ?= pnr-lec-routed pnr-lec-rtl pnr-gls
PNR_WORK        := $(PNR_DIR)/flow
PNR_RESULTS     := $(PNR_WORK)/results/asap7/$(PNR_DESIGN)/base
PNR_NETLIST     := $(PNR_DIR)/syn/$(PNR_DESIGN).v
PNR_ROUTED      := $(PNR_DIR)/$(PNR_DESIGN)_routed
PNR_DESIGN_ARG  := $(if $(filter-out stn_top,$(PNR_DESIGN)),--design $(PNR_DESIGN))
PNR_CONFIG      := $(ROOT)/syn/layout/config.mk
PNR_ROUTER      ?= /usr/local/bin/laypnr
FLOW_HOME       ?= /opt/orfs/flow

.PHONY: pnr pnr-dm pnr-hdr pnr-synth layout layout-report pnr-lec-routed pnr-lec-rtl pnr-gls

pnr: layout
	@failed=""; for check in $(PNR_CHECKS); do $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

# The demosaic's sign-off layout and checks
pnr-dm:
	$(MAKE) --no-print-directory pnr PNR_DESIGN=stn_dm_top

# The HDR merge's sign-off layout and checks
pnr-hdr:
	$(MAKE) --no-print-directory pnr PNR_DESIGN=stn_hdr_top

# The routed netlist against the synthesized one it was laid out from
pnr-lec-routed:
	$(PYTHON) tools/lec.py $(PNR_ROUTED).v --golden-netlist $(PNR_NETLIST) $(PNR_DESIGN_ARG) \
	  --name $(PNR_NAME)/routed --mode $(LEC_MODE) --wall $(LEC_WALL)

# The synthesized netlist against the RTL: unit by unit where the units were kept, else whole.
# The RTL must be the one that was synthesized.
pnr-lec-rtl:
	@sha256sum --check --quiet $(PNR_DIR)/rtl.sha256 || (echo "pnr-lec-rtl: the RTL changed after synthesis"; exit 1)
	$(if $(PNR_KEEP),$(MAKE) --no-print-directory lec-units LEC_DESIGN=$(PNR_DESIGN) LEC_UNITS="$(PNR_KEEP)" \
	  LEC_UNITS_NETLIST=$(PNR_NETLIST) LEC_UNITS_NAME=$(PNR_NAME)/units, \
	  $(PYTHON) tools/lec.py $(PNR_NETLIST) $(PNR_DESIGN_ARG) --name $(PNR_NAME)/synth --mode $(LEC_MODE) \
	  --wall $(LEC_WALL) --stages $(PNR_DIR)/syn/stages $(foreach p,$(PNR_PARAMS),--param $(p)))

# The gate-level smoke test and the X-start check on the routed netlist
pnr-gls:
	$(MAKE) --no-print-directory $(word 1,$(PNR_GLS)) GLS_NETLIST=$(PNR_ROUTED).v GLS_NAME=routed-$(PNR_NAME)
	$(MAKE) --no-print-directory $(word 2,$(PNR_GLS)) GLS_NETLIST=$(PNR_ROUTED).v GLS_NAME=routed-$(PNR_NAME)

pnr-synth:
	@rm -rf $(PNR_DIR)/syn && mkdir -p $(PNR_DIR)/syn
	@echo "synthesis of $(PNR_DESIGN) layout $(PNR_LAYOUT): $(if $(PNR_PARAMS),$(PNR_PARAMS),default build)"
	@echo "$(PNR_PARAMS)" > $(PNR_DIR)/params.txt
	@files="rtl/$(PNR_DESIGN).f $$(grep -v '^[+#]' rtl/$(PNR_DESIGN).f)"; \
	for level in 1 2; do files="$$files $$(sed -n 's|^ *`include "\(.*\)".*|rtl/include/\1|p' $$files)"; done; \
	sha256sum $$(printf '%s\n' $$files | sort -u) > $(PNR_DIR)/rtl.sha256
	STN_ROOT=$(ROOT) STN_OUT=$(PNR_DIR)/syn STN_TOP=$(PNR_DESIGN) STN_THREADS=$$(nproc) STN_PARAMS="$(PNR_PARAMS)" \
	  STN_KEEP="$(PNR_KEEP)" STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" \
	  gatesyn tools/synth.tcl > $(PNR_DIR)/syn/synth.log 2>&1 || (tail -40 $(PNR_DIR)/syn/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(PNR_DIR)/syn

# The flow copies the netlist as its synthesis step and then runs every stage on the router.
layout: pnr-synth
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "layout $(PNR_NAME): flow log in $(PNR_DIR)/flow.log"
	cd $(PNR_WORK) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL STN_LAYOUT_DESIGN=$(PNR_DESIGN) \
	  STN_LAYOUT_KEEP="$(PNR_KEEP)" make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_WORK) \
	  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$$(nproc) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || (tail -40 $(PNR_DIR)/flow.log; exit 1)
	cp $(PNR_RESULTS)/6_final.v   $(PNR_ROUTED).v
	cp $(PNR_RESULTS)/6_final.def $(PNR_ROUTED).def
	cp $(PNR_RESULTS)/6_final.odb $(PNR_ROUTED).odb
	cp $(PNR_RESULTS)/6_final.sdc $(PNR_ROUTED).sdc
	$(PYTHON) syn/layout/layout_report.py --design $(PNR_DESIGN) $(PNR_DIR)

# The report check alone, on a finished layout
layout-report:
	$(PYTHON) syn/layout/layout_report.py --design $(PNR_DESIGN) $(PNR_DIR)

# EQUIVALENCE AND GATE LEVEL

# lec: eqcheck of a netlist against the RTL at the parameters of the shipped build LEC_BUILD
LEC_NETLIST ?= $(BUILD)/syn/stn_top.v
LEC_BUILD   ?= default
LEC_STAGES  ?= $(BUILD)/syn/stages
LEC_NAME    ?= syn
LEC_WALL    ?= 5400
LEC_MODE    ?= replace

lec:
	$(PYTHON) tools/lec.py $(LEC_NETLIST) --name $(LEC_NAME) --mode $(LEC_MODE) --wall $(LEC_WALL) \
	  $(foreach p,$(P_$(LEC_BUILD)),--param $(p)) $(if $(LEC_STAGES),--stages $(LEC_STAGES))

# syn-build: synth.tcl at the parameters of the shipped build SYN_BUILD, into build/syn-SYN_BUILD
SYN_BUILD ?= width256

syn-build:
	@mkdir -p $(BUILD)/syn-$(SYN_BUILD)
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn-$(SYN_BUILD) STN_THREADS=$$(nproc) STN_PARAMS="$(P_$(SYN_BUILD))" \
	  STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" gatesyn tools/synth.tcl > $(BUILD)/syn-$(SYN_BUILD)/synth.log 2>&1 \
	  || (tail -40 $(BUILD)/syn-$(SYN_BUILD)/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn-$(SYN_BUILD)

# syn-units, lec-units: the default build synthesized with its units kept whole, then each unit
# and the logic around them proved on their own, for netlists too large for one proof. Modules
# are proved in the order of LEC_UNITS, each with the kept modules of LEC_BOXES_<module> as boxes,
# so a module is listed after the modules it holds. A module written in variants, one for each
# place that synthesis built unlike the others, is proved variant by variant.
# LEC_DESIGN names the top level, whose units are boxes in the last job: the units of stn_top, or
# the modules of LEC_BOXES_<design>.
LEC_DESIGN ?= stn_top
LEC_UNITS ?= $(PNR_K_units)
LEC_BOXES_stn_snr_pixel := stn_snr_tap stn_snr_norm
LEC_BOXES_stn_snr       := stn_snr_pixel
LEC_BOXES_stn_tnr       := stn_tnr_lane
LEC_BOXES_stn_ring             := stn_ring_store stn_ring_sched
LEC_BOXES_stn_stream_out       := stn_credit_fifo
LEC_BOXES_stn_dm_chroma_pixel  := stn_dm_chroma_tap stn_dm_chroma_norm
LEC_BOXES_stn_dm_chroma        := stn_dm_chroma_pixel
LEC_BOXES_stn_dm_top           := $(DM_UNITS)
LEC_BOXES_stn_hdr_ring         := stn_ring_store stn_ring_sched
LEC_BOXES_stn_hdr_motion       := stn_recip stn_ratio
LEC_BOXES_stn_hdr_merge        := stn_hdr_merge_lane
LEC_BOXES_stn_hdr_top          := $(HDR_UNITS)
LEC_DESIGN_ARG    := $(if $(filter-out stn_top,$(LEC_DESIGN)),--design $(LEC_DESIGN))
LEC_UNITS_NETLIST ?= $(BUILD)/syn-units/stn_top.v
LEC_UNITS_NAME    ?= units

syn-units:
	@mkdir -p $(BUILD)/syn-units
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn-units STN_THREADS=$$(nproc) STN_KEEP="$(LEC_UNITS)" \
	  STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" gatesyn tools/synth.tcl > $(BUILD)/syn-units/synth.log 2>&1 \
	  || (tail -40 $(BUILD)/syn-units/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn-units

lec-units:
	@failed=""; \
	$(foreach unit,$(LEC_UNITS),$(PYTHON) tools/lec.py $(LEC_UNITS_NETLIST) $(LEC_DESIGN_ARG) --name $(LEC_UNITS_NAME)/$(unit) --top $(unit) \
	  $(foreach box,$(LEC_BOXES_$(unit)),--box $(box)) --mode $(LEC_MODE) --wall $(LEC_WALL) || failed="$$failed $(unit)";) \
	$(PYTHON) tools/lec.py $(LEC_UNITS_NETLIST) $(LEC_DESIGN_ARG) --name $(LEC_UNITS_NAME)/$(LEC_DESIGN) \
	  $(if $(LEC_BOXES_$(LEC_DESIGN)),$(foreach box,$(LEC_BOXES_$(LEC_DESIGN)),--box $(box)),--units-as-boxes) \
	  --mode $(LEC_MODE) --wall $(LEC_WALL) || failed="$$failed $(LEC_DESIGN)"; \
	if [ -n "$$failed" ]; then echo "lec-units: not proved:$$failed"; exit 1; fi

# gls, xstart: smoke_small on a netlist in Poppy, four-state from X, with the ASAP7 cell models
# and dv/macros; xstart adds the checker of unknown control outputs
GLS_NETLIST ?= $(BUILD)/syn/stn_top.v
GLS_NAME    ?= syn
GLS_DIR     := $(BUILD)/gls/$(GLS_NAME)
ASAP7_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS    := $(sort $(wildcard $(ASAP7_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(ASAP7_MODEL_DIR)/empty.v

gls-list:
	@test -f $(GLS_NETLIST) || (echo "gls: no netlist at $(GLS_NETLIST)"; exit 1)
	@test $(words $(filter-out %/empty.v,$(ASAP7_MODELS))) -eq 5 || (echo "gls: ASAP7 RVT cell models missing in $(ASAP7_MODEL_DIR)"; exit 1)
	@for f in $(ASAP7_MODELS); do test -f $$f || (echo "gls: $$f is missing"; exit 1) || exit 1; done
	@mkdir -p $(GLS_DIR)
	@printf '%s\n' $(abspath $(GLS_NETLIST)) $(ASAP7_MODELS) > $(GLS_DIR)/netlist.f

gls: gls-list
	$(PYTHON) dv/run_tests.py --sim poppy_gates --rtl $(GLS_DIR)/netlist.f --tb dv/gls/tb_gates.f \
	  --cases $(GLS_DIR)/cases --keep --list dv/tests/ci.txt smoke_small

xstart: gls-list
	$(PYTHON) dv/run_tests.py --sim poppy_gates --rtl $(GLS_DIR)/netlist.f --tb dv/gls/tb_xstart.f \
	  --cases $(GLS_DIR)/xstart --keep --list dv/tests/ci.txt smoke_small
	@grep -q "^X start: [1-9][0-9]* cycles checked" $(GLS_DIR)/xstart/smoke_small/sim.log \
	  || (echo "xstart: the check of unknown outputs did not run"; exit 1)

# gls-dm, xstart-dm: the same for a netlist of the demosaic, with dm_smoke
gls-dm: gls-list
	$(PYTHON) dv/run_tests.py --sim poppy_gates --dm-rtl $(GLS_DIR)/netlist.f --dm-tb dv/gls/tb_dm_gates.f \
	  --cases $(GLS_DIR)/cases --keep --list dv/tests/ci.txt dm_smoke

xstart-dm: gls-list
	$(PYTHON) dv/run_tests.py --sim poppy_gates --dm-rtl $(GLS_DIR)/netlist.f --dm-tb dv/gls/tb_dm_xstart.f \
	  --cases $(GLS_DIR)/xstart --keep --list dv/tests/ci.txt dm_smoke
	@grep -q "^X start: [1-9][0-9]* cycles checked" $(GLS_DIR)/xstart/dm_smoke/sim.log \
	  || (echo "xstart-dm: the check of unknown outputs did not run"; exit 1)

# gls-hdr, xstart-hdr: the same for a netlist of the HDR merge, with hdr_smoke
gls-hdr: gls-list
	$(PYTHON) dv/run_tests.py --sim poppy_gates --hdr-rtl $(GLS_DIR)/netlist.f --hdr-tb dv/gls/tb_hdr_gates.f \
	  --cases $(GLS_DIR)/cases --keep --list dv/tests/ci.txt hdr_smoke

xstart-hdr: gls-list
	$(PYTHON) dv/run_tests.py --sim poppy_gates --hdr-rtl $(GLS_DIR)/netlist.f --hdr-tb dv/gls/tb_hdr_xstart.f \
	  --cases $(GLS_DIR)/xstart --keep --list dv/tests/ci.txt hdr_smoke
	@grep -q "^X start: [1-9][0-9]* cycles checked" $(GLS_DIR)/xstart/hdr_smoke/sim.log \
	  || (echo "xstart-hdr: the check of unknown outputs did not run"; exit 1)

.PHONY: lec syn-build syn-units lec-units gls-list gls xstart gls-dm xstart-dm gls-hdr xstart-hdr synth-dm synth-hdr synth-ltm
