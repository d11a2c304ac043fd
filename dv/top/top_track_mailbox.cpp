#include <cmath>
#include <cstdio>

#include "top_track_util.h"

using namespace kgtrack;

namespace {

constexpr uint32_t kResultRing = 0x00400000;
constexpr uint32_t kDumpRing = 0x00600000;
constexpr unsigned kRingLog2 = 7;
constexpr unsigned kChannel = 5;
constexpr unsigned kDescriptor = 3;
constexpr unsigned kOtherDescriptor = 17;
constexpr uint64_t kLeadBlocks = 600;
constexpr double kReconfigureOffsetHz = 40.0;

}  // namespace

// A host command, a handoff and a tracking update meeting on one channel. Channel 5 tracks
// PRN 3 with the loops closed, so an NCO update reaches its update slot after every dump. The
// host then writes a reconfigure for block F, the block of a code epoch about 30 ms ahead,
// with the carrier rate 40 Hz off and other spacings; it stays pending in the command slot. A
// stop and a second reconfigure for the busy slot are refused with SLVERR, and a capture job
// whose handoff names the channel finds the slot pending and is refused busy. In block F the
// reconfigure applies from sample 0 and the tracking update at the code epoch: the dump that
// the epoch closes ran at the reconfigure's rates, the next one at the update's, within a few
// hertz of the truth, and the generation is kept.
KG_TEST(track_mailbox) {
  std::string path = kgt::option("--band");
  std::vector<uint8_t> samples = kgt::read_file(path);
  std::vector<Satellite> sats = read_truth(path + ".json");
  if (!bench.checks.expect(samples.size() >= 1600000 && sats.size() == 2 && sats[0].prn == kDescriptor &&
                               sats[1].prn == kOtherDescriptor,
                           "band file '%s' with PRN 3 and PRN 17", path.c_str()))
    return;
  const Satellite& sat = sats[0];

  bench.power_on();
  if (kg::kBands == 2) bench.fe_reset(1, true);
  bench.mem.set_latency(1, 8);
  raw_ring_codes(bench, 0);
  kgt::setup_ring(bench, KG_RING_RESULT, kResultRing, 3, true);
  kgt::setup_ring(bench, KG_RING_DUMP, kDumpRing, kRingLog2, true);
  setup_loops(bench, loop_words(15.0, 1.0));
  const uint32_t aiding = static_cast<uint32_t>(std::llround(kTwo32 / 1540.0));
  kgt::write_descriptor(bench, kDescriptor, kgm::CodeDescriptor::ca(sat.prn));
  kgt::write_descriptor(bench, kOtherDescriptor, kgm::CodeDescriptor::ca(sats[1].prn));
  uint32_t timeline = bench.read(KG_FE_BASE(0) + KG_FE_TIMELINE) & 0xFF;
  kgm::ChannelStart start = start_from_truth(sat, kChannel, 2);
  bench.checks.expect(host_command(bench, start, KG_CORR_OP_START, kDescriptor, aiding, timeline) == kg::RESP_OKAY,
                      "start");
  bench.fe_start(0, samples, false);
  bench.run_until([&] { return bench.fe[0].delivered >= 3 * 40920; }, 2000000, "three milliseconds");

  // block F holds a code epoch of the truth away from the block's edges
  uint64_t now_block = bench.fe[0].delivered >> 11;
  double period_samples = 1023.0 / sat.code_rate * kBandRate;
  uint64_t epoch_sample = 0;
  for (double k = std::ceil(((now_block + kLeadBlocks) * 2048.0 - sat.delay) / period_samples);; k++) {
    epoch_sample = static_cast<uint64_t>(std::ceil(sat.delay + k * period_samples));
    if ((epoch_sample & 2047) >= 500 && (epoch_sample & 2047) <= 1500) break;
  }
  uint64_t block_f = epoch_sample >> 11;

  kgm::ChannelStart reconfigure = start;
  reconfigure.block = block_f;
  reconfigure.carr_rate = rate_word(sat.doppler + kReconfigureOffsetHz);
  reconfigure.early = 6;
  reconfigure.very_early = 12;
  uint8_t resp = host_command(bench, reconfigure, KG_CORR_OP_RECONFIG, kDescriptor, aiding, timeline);
  bench.checks.expect(resp == kg::RESP_OKAY, "reconfigure for block %llu answered %u",
                      static_cast<unsigned long long>(block_f), resp);
  uint32_t status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((status & KG_CORR_ST_CMD_PENDING) && (status & 3) == 3,
                      "CHAN_STATUS 0x%08x after the reconfigure: running with the command pending", status);

  // the busy slot refuses the host, then the handoff
  kgm::ChannelStart stop = start;
  stop.block = block_f + 1;
  resp = host_command(bench, stop, KG_CORR_OP_STOP, kDescriptor, aiding, timeline);
  bench.checks.expect(resp == kg::RESP_SLVERR, "stop for a busy slot answered %u, expected SLVERR", resp);
  resp = host_command(bench, reconfigure, KG_CORR_OP_RECONFIG, kDescriptor, aiding, timeline);
  bench.checks.expect(resp == kg::RESP_SLVERR, "second reconfigure for a busy slot answered %u, expected SLVERR", resp);
  kgm::Job job = capture_job(0x72, kOtherDescriptor, static_cast<int32_t>(std::lround(sats[1].doppler)), kChannel,
                             false, 0);
  bench.checks.expect(kgt::push_job(bench, job) == kg::RESP_OKAY, "capture job push");
  if (!bench.run_until([&] { return ring_index(bench, KG_RING_RESULT) >= 1; }, 12000000, "the capture job's result"))
    return;
  kgm::Record result = kgt::read_record(bench, kResultRing);
  uint64_t at_result = bench.fe[0].delivered >> 11;
  std::printf("track_mailbox: reconfigure for block %llu (code epoch at offset %llu), result word 0 0x%08x in block "
              "%llu\n",
              static_cast<unsigned long long>(block_f), static_cast<unsigned long long>(epoch_sample & 2047), result[0],
              static_cast<unsigned long long>(at_result));
  bench.checks.expect(at_result < block_f, "the handoff came before block %llu (block %llu)",
                      static_cast<unsigned long long>(block_f), static_cast<unsigned long long>(at_result));
  bench.checks.expect(((result[0] >> 16) & 7) == KG_RES_DONE && (result[0] & (1u << 19)) &&
                          ((result[0] >> 24) & 7) == KG_HO_REFUSED_BUSY,
                      "capture job detected, handoff refused busy: word 0 0x%08x", result[0]);
  uint32_t irq = bench.read(KG_IRQ_STATUS);
  bench.checks.expect(irq & KG_IRQ_ACQ(KG_ACQ_EVT_HANDOFF_REFUSED), "HANDOFF_REFUSED in IRQ_STATUS 0x%08x", irq);
  status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect((status & KG_CORR_ST_CMD_PENDING) && ((status >> 16) & 0xFF) == 1,
                      "CHAN_STATUS 0x%08x after the refused handoff: command pending, generation 1", status);

  // block F and two code periods after it
  uint64_t until = epoch_sample + 2 * 40920 + 4096;
  if (!bench.checks.expect(until < samples.size(), "the band file covers block F")) return;
  bench.run_until([&] { return bench.fe[0].delivered >= until; }, 16 * (until - bench.fe[0].delivered), "block F");
  bench.run(30000);

  uint32_t dump_count = ring_index(bench, KG_RING_DUMP);
  std::vector<kgm::Record> dumps = ring_records(bench, kDumpRing, kRingLog2, dump_count);
  bench.checks.expect(dump_count <= (1u << kRingLog2), "%u dumps fit the ring", dump_count);
  size_t closing = dumps.size();
  for (size_t i = 0; i < dumps.size(); i++) {
    bench.checks.expect(record_generation(dumps[i]) == 1 && !(dumps[i][0] & (3u << 28)),
                        "dump %zu: word 0 0x%08x, generation 1, no deadline or late bit", i, dumps[i][0]);
    if (dumps[i][2] == block_f) closing = i;
  }
  if (!bench.checks.expect(closing + 1 < dumps.size() && closing > 0, "a dump closed in block F and one after it"))
    return;
  const kgm::Record& before = dumps[closing - 1];
  const kgm::Record& in_f = dumps[closing];
  const kgm::Record& after = dumps[closing + 1];
  std::printf("track_mailbox: carrier rates %.2f Hz before block F, %.2f Hz into its code epoch at offset %u, %.2f Hz "
              "after; truth %.2f Hz\n",
              rate_hz(before[15]), rate_hz(in_f[15]), in_f[3], rate_hz(after[15]), sat.doppler);
  bench.checks.expect(std::fabs(rate_hz(before[15]) - sat.doppler) < 10.0, "tracking before block F: %.2f Hz",
                      rate_hz(before[15]));
  bench.checks.expect(in_f[14] == reconfigure.code_rate && in_f[15] == reconfigure.carr_rate,
                      "dump closed in block F ran at the reconfigure's rates: code 0x%08x carrier 0x%08x, expected "
                      "0x%08x 0x%08x",
                      in_f[14], in_f[15], reconfigure.code_rate, reconfigure.carr_rate);
  bench.checks.expect(std::fabs(rate_hz(after[15]) - sat.doppler) < 10.0 && after[15] != reconfigure.carr_rate,
                      "the update applied at the code epoch of block F: %.2f Hz", rate_hz(after[15]));

  status = bench.read(KG_CORR_BASE + KG_CORR_CHAN_STATUS(kChannel));
  bench.checks.expect(!(status & KG_CORR_ST_CMD_PENDING) && (status & 0x1F03) == 3 && ((status >> 16) & 0xFF) == 1,
                      "CHAN_STATUS 0x%08x after block F: running, generation 1, slot free, no sticky bit", status);
  reconfigure.block = (bench.fe[0].delivered >> 11) + 4;
  resp = host_command(bench, reconfigure, KG_CORR_OP_RECONFIG, kDescriptor, aiding, timeline);
  bench.checks.expect(resp == kg::RESP_OKAY, "a command to the free slot answered %u", resp);
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_MISSED, 0, "CNT_MISSED");
  kgt::expect_read(bench, KG_CORR_BASE + KG_CORR_CNT_LATE, 0, "CNT_LATE");
}
