# Requirement target runs on the full matrix, included by the top Makefile.
# They are not part of make test or make ci. A full-size run takes 9 to 15 GB,
# and on a shared machine the simulator ran the full matrix at about 1.2
# crossings a second, against about 44,000 crossings in target_tree.
#
# Each run is one scenario of dv/tests/cases on one seed, checked event by
# event by the reference model, with the occupancy probes of dv/targets bound
# in. make targets runs them one after another and then the report, which
# fails on a run that did not pass, a figure it cannot read or a missed
# target. make target-run/NAME runs one. TARGET_LOCK names a lock file that
# every run waits for, so that large runs never overlap on a shared machine.

TARGET_RESULTS := $(BUILD_DIR)/targets
TARGET_THREADS ?= 1
TARGET_TIMEOUT ?= 14400
TARGET_LOCK ?=
TARGET_C = dv/tb/nd_stim.c dv/tb/tb_dpi.c dv/targets/tb_wall.c dv/targets/tb_peak.c $(sort $(wildcard dv/model/*.c))

# $(call target_run,NAME,SCENARIO,SIZE,SEED)
TARGET_ALL :=
define target_run
TARGET_ALL += $(1)
target_$(1)_SCENARIO := $(2)
target_$(1)_SIZE := $(3)
target_$(1)_SEED := $(4)
endef

# Full size, in the order they are run
$(eval $(call target_run,tree_1,target_tree,384x400,1))
$(eval $(call target_run,every_pixel_injected,stress_every_pixel_injected,384x400,1))
$(eval $(call target_run,every_pixel_tree,stress_every_pixel_tree,384x400,1))
$(eval $(call target_run,every_pixel_raw,stress_every_pixel_raw,384x400,1))
$(eval $(call target_run,hit_over_latency,stress_hit_over_latency,384x400,1))
$(eval $(call target_run,latency_1000_wrap,stress_latency_1000_wrap,384x400,1))
$(eval $(call target_run,tree_2,target_tree,384x400,2))
$(eval $(call target_run,tree_3,target_tree,384x400,3))
$(eval $(call target_run,square_1,target_square,384x400,1))
$(eval $(call target_run,window_4,target_window_4,384x400,1))
$(eval $(call target_run,raw_1,target_raw,384x400,1))
$(eval $(call target_run,line_1,target_line,384x400,1))
TARGET_FULL := $(TARGET_ALL)

# Proxy of the target scenario on 6 core columns and one lane, and a reduced
# copy to check the scenario and the report. Neither measures a target.
$(eval $(call target_run,proxy_1,target_tree_proxy,384x48,1))
$(eval $(call target_run,proxy_2,target_tree_proxy,384x48,2))
$(eval $(call target_run,proxy_3,target_tree_proxy,384x48,3))
$(eval $(call target_run,line_proxy_1,target_line_proxy,384x48,1))
$(eval $(call target_run,raw_proxy_1,target_raw_proxy,384x48,1))
$(eval $(call target_run,square_proxy_1,target_square_proxy,384x48,1))
$(eval $(call target_run,small,target_small,64x64,1))
$(eval $(call target_run,square_small,target_square_small,64x64,1))

TR ?= $(TARGET_FULL)
TARGET_RUN_TARGETS := $(addprefix target-run/,$(TARGET_ALL))
.PHONY: targets targets-report $(TARGET_RUN_TARGETS)

targets:
	@for run in $(TR); do $(MAKE) --no-print-directory target-run/$$run; done
	@$(MAKE) --no-print-directory targets-report TR="$(TR)"

targets-report:
	@python3 dv/targets/report.py $(TARGET_RESULTS) $(TR)

$(TARGET_RUN_TARGETS): target-run/%:
	@mkdir -p $(TARGET_RESULTS)
	@dv/mk/run_one.sh $(TARGET_RESULTS)/$* $(TARGET_TIMEOUT) "target $* seed $(target_$*_SEED)" -- \
	  $(if $(TARGET_LOCK),flock $(TARGET_LOCK)) /usr/bin/time -v -o $(TARGET_RESULTS)/$*.time \
	  $(call sim_command,tb_top,dv/targets/tb_$(target_$*_SIZE).f,$(TARGET_C),$(target_$*_SEED),,\
	  +scenario=dv/tests/cases/$(target_$*_SCENARIO).cfg +run_dir=$(TARGET_RESULTS)/$* \
	  $(call sim_threads_option,$(TARGET_THREADS)))
	@mv $(TARGET_RESULTS)/$*.time $(TARGET_RESULTS)/$*/time.log 2> /dev/null || true
