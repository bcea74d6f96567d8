# FORMAL PROOFS
# SymbiYosys proofs on small harnesses, one .sby per proof. A proof that
# fails, times out or ends undecided fails the target.
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_PROOFS := \
	reseq_window \
	reseq_data \
	link_ctrl \
	spray_lane \
	spray_ingress \
	rs_dec \
	replay \
	replay_nak

.PHONY: formal

# The proofs run JOBS at a time, the longest first. Each gets its own folder,
# because run_formal.sh writes the small definitions into the folder it is given.
FORMAL_LONG := rs_dec spray_ingress

formal:
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(filter $(FORMAL_LONG),$(FORMAL_PROOFS)) $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS)) | \
	  xargs -P $(JOBS) -I{} formal/run_formal.sh $(FORMAL_BUILD)/{} {}
