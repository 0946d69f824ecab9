# Proofs of the host write order, prefetch freshness and instruction read slot

HOST_FORMAL_TASKS := order order_cover slot slot_cover

.PHONY: formal-host $(addprefix formal-host-,$(HOST_FORMAL_TASKS))

formal-host: $(addprefix formal-host-,$(HOST_FORMAL_TASKS))

$(addprefix formal-host-,$(HOST_FORMAL_TASKS)): formal-host-%:
	@echo "formal-host: task $*"
	formal/run_proof.sh formal/host/host.sby $* $(BUILD_DIR)/formal/host
