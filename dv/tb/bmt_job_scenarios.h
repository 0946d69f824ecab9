// Job DMA and interrupt scenarios

#pragma once

#include <string>

#include "bmt_testbench.h"

namespace bmt_tb {

// Job registers: fields in the lookaside build, SLVERR in the inline build
void scenario_job_regs(Testbench& tb, const Program& program);
// Jobs that do not reach the program, completions, job interrupt causes, and both resets with jobs in flight
void scenario_job_host(Testbench& tb, const Program& program);
// irq with each cause's enable alone and with every other enable, for the causes read from IRQ_STATUS
void check_each_cause(Testbench& tb, uint64_t causes, const std::string& when);
// Jobs that reach a program in lockstep with the model, and their results and completions
void scenario_job_program(Testbench& tb, const Program& program);
// The same with packet read errors on every fifth job and a job that does not run after every sixth
void scenario_job_program_errors(Testbench& tb, const Program& program);
// The forwarding program on IPv4 jobs, halted by the host once every result is in
void scenario_job_forward(Testbench& tb, const Program& program);
// Jobs beyond the ring's room before the program runs, then results against held write
// responses and held write data
void scenario_job_backlog(Testbench& tb, const Program& program);
// A program that raises causes, then each cause with its own enable on and the others off
void scenario_irq_each(Testbench& tb, const Program& program);
// Table DMA reads and job DMA reads at once, with the reads outstanding of both counted
void scenario_job_dma_both(Testbench& tb, const Program& program);
// Core resets swept over the start of the descriptor, packet, result or completion transfers
void scenario_job_reset_sweep_descriptor(Testbench& tb, const Program& program);
void scenario_job_reset_sweep_packet(Testbench& tb, const Program& program);
void scenario_job_reset_sweep_result(Testbench& tb, const Program& program);
void scenario_job_reset_sweep_completion(Testbench& tb, const Program& program);

}  // namespace bmt_tb
