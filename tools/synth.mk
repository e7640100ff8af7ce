# Hierarchical synthesis of the full-size chip with gatesyn, and timing of
# every block with laypnr's timer. The block list is syn/blocks.mk.
# make synth builds every block, times it and writes build/synth/reports.

include syn/blocks.mk

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_REPORTS := $(SYNTH_DIR)/reports
SYNTH_THREADS ?= 2

# ASAP7 RVT cells of the slow (WC) and fast (BC) corners
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
asap7_libs = $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz)
SYNTH_LIBS_WC := $(call asap7_libs,SS)
SYNTH_LIBS_BC := $(call asap7_libs,FF)
# The platform's cells barred from synthesis; the RTL places its own clock gates
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth_block_dir = $(SYNTH_DIR)/$(1)
synth_netlist = $(SYNTH_DIR)/$(1)/$(1).v
synth_model = $(SYNTH_DIR)/$(2)/$(if $(filter $(2),$(TIMING_BOXED_MODEL_BLOCKS)),model,timing)/$(2)_$(1).lib
synth_models = $(foreach block,$(SYNTH_MODELS_$(2)),$(call synth_model,$(1),$(block)))
box_models = $(foreach block,$(SYNTH_BOX_MODELS_$(2)),$(call synth_model,$(1),$(block)))
timing_models = $(foreach block,$(TIMING_MODELS_$(2)),$(call synth_model,$(1),$(block)))
synth_macros = $(foreach macro,$(SYNTH_MACROS_$(1)),$(ASAP7_LIB_DIR)/$(macro).lib)
timing_macros = $(sort $(foreach part,$(TIMING_PARTS_$(1)),$(call synth_macros,$(part))))

# The matrix (full-size pixel ports) and the chip top (timed whole) take
# several GB; SYNTH_HEAVY_PREFIX (a lock command, say) goes before their steps
SYNTH_HEAVY_BLOCKS := nd_matrix nd_top
SYNTH_HEAVY_PREFIX ?=

# Run time (s) and peak memory (KB) of a step go to FILE.time
timed = /usr/bin/time -f "%e %M" -o $(1).time

SYNTH_DONE := $(foreach block,$(SYNTH_BLOCKS),$(SYNTH_DIR)/$(block)/synth.done)
TIMING_DONE := $(foreach block,$(SYNTH_BLOCKS),$(SYNTH_DIR)/$(block)/timing.done)

.PHONY: synth synth-blocks

synth: $(TIMING_DONE)
	@tools/synth_summary.py $(SYNTH_DIR) $(SYNTH_REPORTS) \
	  $(foreach block,$(SYNTH_BLOCKS),$(block):$(SYNTH_INSTANCES_$(block)):$(subst $(eval) ,+,$(SYNTH_MODELS_$(block)) $(SYNTH_BOXES_$(block))))

synth-blocks: $(SYNTH_DONE)

# One block: synthesis at WC, then timing at WC and BC
define synth_rules
$(SYNTH_DIR)/$(1)/synth.done: $(call SYNTH_LIST,$(1)) $(call SYNTH_SDC,$(1)) syn/blocks.mk tools/synth_block.tcl \
    $(call synth_models,WC,$(1)) $(call box_models,WC,$(1))
	@rm -rf $(SYNTH_DIR)/$(1) && mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@SYNTH_TOP=$(1) SYNTH_LIST=$(call SYNTH_LIST,$(1)) SYNTH_SDC=$(call SYNTH_SDC,$(1)) \
	  SYNTH_OUT=$(SYNTH_DIR)/$(1) SYNTH_LIBS="$(SYNTH_LIBS_WC)" \
	  SYNTH_MODELS="$(call synth_models,WC,$(1)) $(call box_models,WC,$(1)) $(call synth_macros,$(1))" \
	  SYNTH_BOXES="$(SYNTH_BOXES_$(1))" \
	  SYNTH_KEEP="$(SYNTH_KEEP_$(1))" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_THREADS=$(SYNTH_THREADS) \
	  $(if $(filter $(1),$(SYNTH_HEAVY_BLOCKS)),$(SYNTH_HEAVY_PREFIX)) \
	  $(call timed,$(SYNTH_DIR)/$(1)/synth) gatesyn tools/synth_block.tcl > $(SYNTH_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/$(1)/synth.log; echo "synth $(1): FAILED"; exit 1; }
	@test -s $(call synth_netlist,$(1)) || { echo "synth $(1): no netlist"; exit 1; }
	@touch $$@

$(SYNTH_DIR)/$(1)/timing.done: $(SYNTH_DIR)/$(1)/synth.done tools/synth_timing.tcl \
    $(foreach part,$(TIMING_PARTS_$(1)),$(SYNTH_DIR)/$(part)/synth.done) \
    $(call timing_models,WC,$(1))
	@rm -rf $(SYNTH_DIR)/$(1)/timing
	@echo "timing $(1)"
	@TIMING_TOP=$(1) TIMING_SDC=$(call SYNTH_SDC,$(1)) TIMING_OUT=$(SYNTH_DIR)/$(1)/timing \
	  TIMING_NETLISTS="$(foreach part,$(TIMING_PARTS_$(1)),$(call synth_netlist,$(part)))" \
	  TIMING_LIBS_WC="$(SYNTH_LIBS_WC)" TIMING_LIBS_BC="$(SYNTH_LIBS_BC)" \
	  TIMING_MODELS_WC="$(call timing_models,WC,$(1)) $(call timing_macros,$(1))" \
	  TIMING_MODELS_BC="$(call timing_models,BC,$(1)) $(call timing_macros,$(1))" \
	  TIMING_MODEL=$(if $(filter $(1),$(TIMING_MODEL_BLOCKS)),1,0) \
	  TIMING_CHECKS=$(if $(filter $(1),$(TIMING_CHECK_BLOCKS)),1,0) \
	  $(if $(filter $(1),$(SYNTH_HEAVY_BLOCKS)),$(SYNTH_HEAVY_PREFIX)) \
	  $(call timed,$(SYNTH_DIR)/$(1)/timing) laypnr -exit -no_splash -threads $(SYNTH_THREADS) tools/synth_timing.tcl \
	  > $(SYNTH_DIR)/$(1)/timing.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/$(1)/timing.log; echo "timing $(1): FAILED"; exit 1; }
	@test -s $(SYNTH_DIR)/$(1)/timing/slack.rpt || { echo "timing $(1): no slack report"; exit 1; }
	@touch $$@

$(foreach corner,WC BC,$(call synth_model,$(corner),$(1))): \
    $(SYNTH_DIR)/$(1)/$(if $(filter $(1),$(TIMING_BOXED_MODEL_BLOCKS)),model,timing).done

# Timing model of a block with the blocks it places left as empty boxes
$(SYNTH_DIR)/$(1)/model.done: $(SYNTH_DIR)/$(1)/synth.done tools/synth_timing.tcl
	@rm -rf $(SYNTH_DIR)/$(1)/model
	@echo "model $(1)"
	@TIMING_TOP=$(1) TIMING_SDC=$(call SYNTH_SDC,$(1)) TIMING_OUT=$(SYNTH_DIR)/$(1)/model \
	  TIMING_NETLISTS="$(call synth_netlist,$(1))" \
	  TIMING_LIBS_WC="$(SYNTH_LIBS_WC)" TIMING_LIBS_BC="$(SYNTH_LIBS_BC)" TIMING_MODEL=1 TIMING_CHECKS=0 \
	  $(call timed,$(SYNTH_DIR)/$(1)/model) laypnr -exit -no_splash -threads $(SYNTH_THREADS) tools/synth_timing.tcl \
	  > $(SYNTH_DIR)/$(1)/model.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/$(1)/model.log; echo "model $(1): FAILED"; exit 1; }
	@test -s $(call synth_model,WC,$(1)) -a -s $(call synth_model,BC,$(1)) || { echo "model $(1): no model"; exit 1; }
	@touch $$@
endef

$(foreach block,$(SYNTH_BLOCKS),$(eval $(call synth_rules,$(block))))
