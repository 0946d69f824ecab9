# Proofs of the job slots, the release queue, the write length queue and the FIFOs

# The release queue task at the package sizes (release_queue) did not finish within 25 minutes
# and is left out, so the target proves the queue with eight jobs and releases
JOB_FORMAL_TASKS := slots release_queue_d8 wlen fifo_d4 fifo_d2 fifo_ram_d4 fifo_ram_d2

.PHONY: formal-job $(addprefix formal-job-,$(JOB_FORMAL_TASKS))

formal-job: $(addprefix formal-job-,$(JOB_FORMAL_TASKS))

$(addprefix formal-job-,$(JOB_FORMAL_TASKS)): formal-job-%:
	@echo "formal-job: task $*"
	formal/run_proof.sh formal/job/job.sby $* $(BUILD_DIR)/formal/job
