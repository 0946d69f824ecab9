// Checker bind of the job slot table

bind bmt_job_slots bmt_job_slots_chk u_slots_chk (
  .clk                    (clk),
  .core_rst_n             (core_rst_n),
  .slots_fetch_free_valid (slots_fetch_free_valid),
  .slots_fetch_free_slot  (slots_fetch_free_slot),
  .fetch_slots_alloc      (fetch_slots_alloc),
  .result_slots_slot      (result_slots_slot),
  .slots_result_valid     (slots_result_valid),
  .result_slots_free      (result_slots_free),
  .order_slots_slot       (order_slots_slot),
  .order_slots_end        (order_slots_end),
  .slots_all_busy         (slots_all_busy)
);
