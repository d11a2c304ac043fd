#include "kg_model.h"
#include "kg_regs.h"

namespace kgm {

Job Job::make(unsigned tag, unsigned band, unsigned rate, unsigned source, unsigned code, unsigned ms,
              unsigned bins, unsigned spacing, int32_t centre) {
  Job job;
  job.word[0] = (tag & 0xFF) | ((band & 3) << 8) | ((rate & 1) << 10) | ((source & 3) << 12) | ((code & 0x3F) << 16);
  job.word[1] = ((ms - 1) & 0xF) | ((bins & 0xFF) << 8) | (0x30u << 24);
  job.word[2] = spacing & 0xFFFF;
  job.word[3] = static_cast<uint32_t>(centre);
  return job;
}

int job_check(const Job& job, const Build& build) {
  bool invalid = job.band() >= build.bands || (job.rate() == 1 && build.log2_max < 14) || job.source() == 3 ||
                 job.bins() == 0 || (job.rate() == 1 && job.ms() > 4) || job.centre() < -(1 << 23) ||
                 job.centre() > (1 << 23) - 1 ||
                 (job.source() == KG_JOB_SRC_LOAD &&
                  ((job.load_addr() & 0x3F) != 0 || job.load_words() == 0 || job.load_words() > 4096)) ||
                 (job.handoff() && job.handoff_channel() >= build.channels);
  return invalid ? static_cast<int>(KG_RES_BAD_JOB) : -1;
}

Record early_result(const Job& job, unsigned status, bool reacquisition) {
  Record record{};
  unsigned source = reacquisition ? KG_JOB_SRC_CAPTURE : job.source();
  record[0] = KG_REC_TYPE_RESULT | (job.tag() << 8) | ((status & 7) << 16) | (reacquisition ? 1u << 27 : 0);
  record[1] = job.code() | ((job.band() & 3) << 6) | (job.rate() << 8) | ((source & 3) << 9) |
              (job.handoff_channel() << 16);
  return record;
}

uint16_t early_result_mask() {
  return static_cast<uint16_t>(0xFFFF & ~(1u << 9));
}

uint8_t JobQueueModel::push(const Job& job) {
  if (queue.size() >= kDepth) return SLVERR;
  queue.push_back(job);
  flushed.push_back(false);
  jobs_in++;
  return OKAY;
}

void JobQueueModel::flush() {
  for (size_t i = 0; i < flushed.size(); i++) flushed[i] = true;
}

bool JobQueueModel::pop(Job& job, bool& was_flushed) {
  if (queue.empty()) return false;
  job = queue.front();
  was_flushed = flushed.front();
  queue.erase(queue.begin());
  flushed.erase(flushed.begin());
  return true;
}

std::vector<Job> JobQueueModel::soft_reset() {
  std::vector<Job> aborted = queue;
  queue.clear();
  flushed.clear();
  jobs_in = 0;
  return aborted;
}

Record soft_reset_result(const Job& job, bool reacquisition) {
  return early_result(job, KG_RES_ABORT_SOFT_RESET, reacquisition);
}

}  // namespace kgm
