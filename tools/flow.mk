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

# synth: the default build at the slow corner, 333 MHz
synth:
	@mkdir -p $(BUILD)/syn
	STN_ROOT=$(ROOT) STN_OUT=$(BUILD)/syn STN_THREADS=$$(nproc) STN_LIBS="$(ASAP7_SLOW) $(ASAP7_MACROS)" \
	  gatesyn tools/synth.tcl > $(BUILD)/syn/synth.log 2>&1 || (tail -40 $(BUILD)/syn/synth.log; exit 1)
	@$(PYTHON) tools/syn_report.py $(BUILD)/syn
