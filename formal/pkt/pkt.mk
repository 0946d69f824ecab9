# Proofs of the ring release order

PKT_FORMAL_TASKS := release release_cover

.PHONY: formal-pkt $(addprefix formal-pkt-,$(PKT_FORMAL_TASKS))

formal-pkt: $(addprefix formal-pkt-,$(PKT_FORMAL_TASKS))

$(addprefix formal-pkt-,$(PKT_FORMAL_TASKS)): formal-pkt-%:
	@echo "formal-pkt: task $*"
	formal/run_proof.sh formal/pkt/pkt.sby $* $(BUILD_DIR)/formal/pkt
