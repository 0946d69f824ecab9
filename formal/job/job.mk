# Proofs of the job slots, the flop FIFO and the RAM FIFO

JOB_FORMAL_TASKS := slots fifo_d4 fifo_d2 fifo_ram_d4 fifo_ram_d2

.PHONY: formal-job $(addprefix formal-job-,$(JOB_FORMAL_TASKS))

formal-job: $(addprefix formal-job-,$(JOB_FORMAL_TASKS))

$(addprefix formal-job-,$(JOB_FORMAL_TASKS)): formal-job-%:
	@echo "formal-job: task $*"
	formal/run_proof.sh formal/job/job.sby $* $(BUILD_DIR)/formal/job
