// Job runner of the reference model

#include <cstdint>
#include <fstream>
#include <iostream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "bmt_model.h"
#include "bmt_model_job.h"
#include "bmt_model_pktq.h"

namespace {

// Frames held at once, as the forwarding runner holds them
constexpr unsigned kHeldFrames = 8;
constexpr uint64_t kIdleSteps = 20000;
constexpr uint64_t kLineBytes = 64;
constexpr unsigned kFirstGeneration = 1;

struct ErrorRange {
  uint64_t first = 0;
  uint64_t last = 0;
  bool write = false;
  uint8_t response = 0;
};

struct Round {
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> writes;
  std::vector<ErrorRange> errors;
  uint16_t jobs = 0;
};

struct Setup {
  uint64_t jq_base = 0;
  unsigned jq_log2 = 0;
  uint64_t cq_base = 0;
  unsigned cq_log2 = 0;
  std::vector<Round> rounds;
};

int fail(const std::string& text) {
  std::cout << "FAIL bmt_job_run: " << text << std::endl;
  return 1;
}

std::vector<uint8_t> hex_bytes(const std::string& text) {
  std::vector<uint8_t> bytes;
  for (size_t at = 0; at + 1 < text.size(); at += 2) {
    bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(at, 2), nullptr, 16)));
  }
  return bytes;
}

std::string hex_text(const std::vector<uint8_t>& bytes) {
  static const char kDigits[] = "0123456789abcdef";
  std::string text;
  for (uint8_t byte : bytes) {
    text += kDigits[byte >> 4];
    text += kDigits[byte & 15];
  }
  return text;
}

// One bundle a line, syllable 3 first
bool read_program(const std::string& path, bmt::Model& model) {
  std::ifstream in(path);
  std::string line;
  uint16_t pc = 0;
  while (std::getline(in, line)) {
    if (line.size() < 32) continue;
    bmt::Bundle bundle{};
    for (unsigned slot = 0; slot < 4; ++slot) {
      bundle[slot] = static_cast<uint32_t>(std::stoul(line.substr(24 - 8 * slot, 8), nullptr, 16));
    }
    model.write_imem(pc++, bundle);
  }
  return pc > 0;
}

// Lines: "rings JQ_BASE JQ_LOG2 CQ_BASE CQ_LOG2", then per round "round", "write ADDR HEX",
// "error FIRST LAST read|write RESP" and "jobs COUNT"
bool read_setup(const std::string& path, Setup* setup, std::string* error) {
  std::ifstream in(path);
  if (!in) {
    *error = "cannot open " + path;
    return false;
  }
  std::string line;
  unsigned number = 0;
  while (std::getline(in, line)) {
    ++number;
    std::istringstream words(line);
    std::string key;
    if (!(words >> key)) continue;
    bool good = true;
    if (key == "rings") {
      words >> std::hex >> setup->jq_base >> std::dec >> setup->jq_log2 >> std::hex >> setup->cq_base >> std::dec >>
          setup->cq_log2;
    } else if (key == "round") {
      setup->rounds.emplace_back();
    } else if (setup->rounds.empty()) {
      good = false;
    } else if (key == "write") {
      uint64_t addr = 0;
      std::string data;
      words >> std::hex >> addr >> data;
      setup->rounds.back().writes.emplace_back(addr, hex_bytes(data));
    } else if (key == "error") {
      ErrorRange range;
      std::string kind;
      unsigned response = 0;
      words >> std::hex >> range.first >> range.last >> kind >> std::dec >> response;
      range.write = kind == "write";
      range.response = static_cast<uint8_t>(response);
      good = kind == "write" || kind == "read";
      setup->rounds.back().errors.push_back(range);
    } else if (key == "jobs") {
      words >> setup->rounds.back().jobs;
    } else {
      good = false;
    }
    if (!good || words.fail()) {
      *error = path + ":" + std::to_string(number) + ": cannot read '" + line + "'";
      return false;
    }
  }
  return !setup->rounds.empty();
}

// Result frames and releases to the job model, in the order their descriptors were queued
void feed_jobs(bmt::PacketQueue& queue, bmt::JobModel& jobs) {
  while (!queue.egress.empty() || !queue.releases.empty()) {
    const bool result_first = !queue.egress.empty() &&
                              (queue.releases.empty() || queue.egress.front().descriptor <= queue.releases.front().descriptor);
    if (result_first) {
      const bmt::EgressFrame& frame = queue.egress.front();
      jobs.result(frame.bytes, frame.meta, frame.error);
      queue.egress.pop_front();
    } else {
      jobs.release(queue.releases.front().frame);
      queue.releases.pop_front();
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4 && argc != 5) {
    std::cerr << "usage: bmt_job_run PROGRAM.hex SETUP ENDS [MAX_STEPS]\n";
    return 2;
  }
  const uint64_t max_steps = argc == 5 ? std::stoull(argv[4]) : 400000;
  Setup setup;
  std::string error;
  if (!read_setup(argv[2], &setup, &error)) return fail(error.empty() ? "no round in " + std::string(argv[2]) : error);

  bmt::Config config;
  config.lookaside = true;
  bmt::Model model(config);
  if (!read_program(argv[1], model)) return fail("no program in " + std::string(argv[1]));
  auto& queue = model.packet_queue();
  queue.record_releases = true;
  queue.frames_carry_fcs = false;

  // Host memory and its error ranges, which the job model reads through
  std::map<uint64_t, uint8_t> host;
  const std::vector<ErrorRange>* errors = nullptr;
  bmt::JobModel jobs(
      [&host](uint64_t addr) {
        auto found = host.find(addr);
        return found == host.end() ? uint8_t{0} : found->second;
      },
      [&errors](uint64_t addr, bool write) {
        for (const auto& range : *errors) {
          if (range.write == write && range.first <= addr && addr <= range.last) return range.response;
        }
        return uint8_t{0};
      });

  std::ofstream out(argv[3]);
  uint64_t steps_total = 0;
  uint64_t results_before = 0;
  uint64_t released_before = 0;
  for (size_t round = 0; round < setup.rounds.size(); ++round) {
    const Round& current = setup.rounds[round];
    for (const auto& [addr, bytes] : current.writes) {
      for (size_t at = 0; at < bytes.size(); ++at) host[addr + at] = bytes[at];
    }
    errors = &current.errors;

    // Each round starts from a core reset with the producer index written once
    model.reset();
    jobs.reset();
    jobs.configure(setup.jq_base, setup.jq_log2, setup.cq_base, setup.cq_log2);
    jobs.producer(current.jobs);

    // Frames arrive while few are held, each with a tag of its own slot
    size_t next = 0;
    uint64_t last_progress = 0;
    uint64_t step = 0;
    for (; step < max_steps; ++step) {
      while (jobs.frame_job(next) && queue.frames_held() < kHeldFrames) {
        const bmt::JobRecord& job = *jobs.frame_job(next);
        const uint64_t tag = (kFirstGeneration << 6 | (next % bmt::JobModel::kSlots)) << bmt::JobModel::kTagShift;
        const std::string taken = jobs.take_frame(job.meta | tag, step);
        if (!taken.empty()) return fail(taken);
        bmt::IngressFrame frame;
        frame.bytes = jobs.packet_bytes(job);
        frame.meta = job.meta | tag;
        frame.error = job.read_error;
        const std::string refusal = queue.arrive(frame, step);
        if (!refusal.empty()) return fail("frame of job " + std::to_string(job.index) + " refused: " + refusal);
        queue.finish(step);
        ++next;
        last_progress = step;
      }
      const bmt::StepResult result = model.step();
      if (result.fault != bmt::Fault::kNone || result.halt) {
        return fail("the program stopped at PC " + std::to_string(result.pc) + " with fault " +
                    std::to_string(static_cast<unsigned>(result.fault)));
      }
      if (!queue.egress.empty() || !queue.releases.empty()) last_progress = step;
      feed_jobs(queue, jobs);
      if (queue.descriptors()) queue.sent_through(queue.descriptors() - 1, step);
      if (!jobs.frame_job(next) && jobs.in_flight() == 0 && step - last_progress > kIdleSteps) break;
    }
    steps_total += step;
    if (jobs.in_flight() != 0) {
      return fail("round " + std::to_string(round) + ": " + std::to_string(jobs.in_flight()) + " jobs in flight after " +
                  std::to_string(step) + " bundles");
    }
    if (jobs.strays() != 0) return fail("round " + std::to_string(round) + ": stray result, " + jobs.last_stray());

    // Each job's end, with the tag of a result taken out of its metadata
    out << "round " << round << " " << current.jobs << "\n";
    std::map<uint16_t, uint64_t> tags;
    size_t frames = 0;
    for (const auto& job : jobs.jobs()) {
      if (job.runs()) tags[job.index] = (kFirstGeneration << 6 | (frames++ % bmt::JobModel::kSlots)) << bmt::JobModel::kTagShift;
    }
    for (uint16_t index = 0; index < current.jobs; ++index) {
      bmt::JobEnd end;
      if (!jobs.take_end(index, &end)) {
        return fail("round " + std::to_string(round) + ": job " + std::to_string(index) + " never ended");
      }
      const bmt::JobCompletion& completion = end.completion;
      const bool tagged = !(completion.status & (bmt::JobModel::kNoResult | bmt::JobModel::kMalformed |
                                                 bmt::JobModel::kDescError));
      uint64_t meta = completion.meta;
      if (tagged) {
        if ((meta & bmt::JobModel::kTagMask) != tags[index]) {
          return fail("round " + std::to_string(round) + ": the result of job " + std::to_string(index) +
                      " does not carry the tag of its frame in metadata bits 15:8");
        }
        meta &= ~bmt::JobModel::kTagMask;
      }
      out << std::hex << "end " << completion.index << " " << unsigned(completion.status) << " " << completion.bytes
          << " " << meta << " " << int(tagged) << " " << end.address << " " << end.size << " "
          << (end.written.empty() ? "-" : hex_text(end.written)) << std::dec << "\n";
    }
    std::cout << "bmt_job_run: round " << round << ": " << current.jobs << " jobs, " << jobs.frames_taken()
              << " as frames, " << jobs.results() - results_before << " results, " << jobs.no_results() - released_before
              << " released, " << step << " bundles" << std::endl;
    results_before = jobs.results();
    released_before = jobs.no_results();
  }
  if (!out) return fail("cannot write " + std::string(argv[3]));
  std::cout << "PASS bmt_job_run: " << setup.rounds.size() << " rounds in " << steps_total << " bundles" << std::endl;
  return 0;
}
