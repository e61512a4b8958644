# Unit test of the list sorter

PATH_TB := dv/tb/path

TESTS += test-cb-path-sort

test-cb-path-sort:
	@echo "test: cb_path_sort_tb, seed $(SEED)"
	$(call sim_run,$(PATH_TB)/cb_path_sort_tb.f,cb_path_sort_tb,$(SEED),,$(call random_start,cb_path_sort))
