# One-line RTL mutants against each unit's own test

MUTANT_SCRIPT := scripts/mutants.py
# Run three rows at a time. The mutant run is the longest single job of make ci and holds
# only one of its slots.
MUTANT_JOBS ?= 3

# Units whose own tests pass; cb_csr and cb_tbl are tested by the top-level test. cb_top is
# left out, because each of its rows compiles the top-level testbench under Verilator, which
# takes about eight minutes on one job.
MUTANT_UNITS := cb_out cb_llr_in cb_sched cb_rrec cb_quant cb_plan cb_pe cb_path cb_dec cb_core \
  cb_csr cb_tbl

TESTS += mutants

.PHONY: mutants mutants-all

mutants:
	@echo "test: mutants of $(MUTANT_UNITS)"
	$(PYTHON) $(MUTANT_SCRIPT) run --jobs $(MUTANT_JOBS) --units "$(MUTANT_UNITS)"
	$(PYTHON) $(MUTANT_SCRIPT) check --units "$(MUTANT_UNITS)"

# Every row, including units that are not in CI yet
mutants-all:
	@echo "test: every mutant in the table"
	$(PYTHON) $(MUTANT_SCRIPT) run --jobs $(MUTANT_JOBS)

# Miters of the surviving mutants against the original, outside CI. Each control is a
# planted change of the same register that its miter must report as a difference.
MUTANT_PROOFS := m37 m41 m64 m68

# Rows proved equivalent whole by eqy, which have no control. One job each, so that a run
# under make -j2 holds two cores.
MUTANT_EQY_PROOFS := m09 m25 m62 m63
MUTANT_EQY_JOBS ?= 1

.PHONY: mutants-prove $(addprefix mutants-prove-,$(MUTANT_PROOFS) $(MUTANT_EQY_PROOFS)) \
  $(addprefix mutants-control-,$(MUTANT_PROOFS))

mutants-prove: $(addprefix mutants-prove-,$(MUTANT_PROOFS)) $(addprefix mutants-control-,$(MUTANT_PROOFS)) \
  $(addprefix mutants-prove-,$(MUTANT_EQY_PROOFS))
	@echo "mutants-prove: $(words $(MUTANT_PROOFS) $(MUTANT_EQY_PROOFS)) proved equivalent, $(words $(MUTANT_PROOFS)) controls caught"

# Time limit of each proof in seconds. The large-build miter of m41 took 1,843 s on a loaded
# machine once the reorder buffer carried its UCI flags.
MUTANT_PROVE_TIMEOUT ?= 1200
MUTANT_PROVE_TIMEOUT_m41 ?= 2700

$(addprefix mutants-prove-,$(MUTANT_PROOFS)): mutants-prove-%:
	$(PYTHON) $(MUTANT_SCRIPT) prove $* --timeout $(or $(MUTANT_PROVE_TIMEOUT_$*),$(MUTANT_PROVE_TIMEOUT))

$(addprefix mutants-control-,$(MUTANT_PROOFS)): mutants-control-%:
	$(PYTHON) $(MUTANT_SCRIPT) prove $* --control

# The eqy proofs of m25 and m63 took 1,051 s and 836 s with one job on version 1.2.
MUTANT_EQY_TIMEOUT ?= 2400

$(addprefix mutants-prove-,$(MUTANT_EQY_PROOFS)): mutants-prove-%:
	$(PYTHON) $(MUTANT_SCRIPT) prove $* --jobs $(MUTANT_EQY_JOBS) --timeout $(MUTANT_EQY_TIMEOUT)

# Group sequence of m86 against the original for every legal E_r, in a model of the walk's
# registers and checks. This is evidence, not a proof, so m86 stays a known issue.
.PHONY: mutants-walk-rooms

mutants-walk-rooms:
	$(PYTHON) dv/mutants/walk_rooms.py
