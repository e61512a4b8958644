# Unit test of the code plan

PLAN_TB := dv/tb/plan
PLAN_VECTORS := $(BUILD_DIR)/plan/plan_vectors.txt
PLAN_RANDOM = $(call random_start,cb_plan)

TESTS += test-cb-plan

# Reference plans for every valid code, checked against the frame generator
$(PLAN_VECTORS): $(PLAN_TB)/plan_ref.py dv/gen/cb_frames.py
	@mkdir -p $(dir $@)
	$(PYTHON) $(PLAN_TB)/plan_ref.py --cross-check -o $@

test-cb-plan: $(PLAN_VECTORS)
	@echo "test: cb_plan_tb, seed $(SEED)"
	$(call sim_run,$(PLAN_TB)/cb_plan_tb.f,cb_plan_tb,$(SEED),+vectors=$(abspath $(PLAN_VECTORS)),$(PLAN_RANDOM))
