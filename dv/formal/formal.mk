# ============================================================================
# formal.mk : SymbiYosys proofs and the faults that must break them
# ============================================================================

# Proofs and their settings are listed in dv/formal/run.sh, and FORMAL_PROOFS
# picks some of them. FORMAL_JOBS proofs run side by side, half the processors
# by default. Each proof has FORMAL_TIMEOUT seconds, apart from the longer
# limits that run.sh gives, and a time-out, an error or an undecided proof
# fails make formal.
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_TIMEOUT ?= 240
FORMAL_JOBS    ?=
FORMAL_PROOFS  ?=
FORMAL_FAULTS  ?=

FORMAL_ENV     := FORMAL_BUILD=$(FORMAL_BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
                  $(if $(FORMAL_JOBS),FORMAL_JOBS=$(FORMAL_JOBS))

.PHONY: formal formal-faults

formal:
	@$(FORMAL_ENV) dv/formal/run.sh proofs $(FORMAL_PROOFS)

# Each row of dv/formal/faults.tsv is applied to a copy of rtl/ and must make
# its proof fail with a counterexample
formal-faults:
	@$(FORMAL_ENV) dv/formal/run.sh faults $(FORMAL_FAULTS)
