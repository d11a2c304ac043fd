#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <vector>

namespace kgm {

enum : uint8_t { OKAY = 0, SLVERR = 2, DECERR = 3 };

struct Build {
  unsigned bands;
  unsigned channels;
  unsigned lanes;
  unsigned log2_max;

  static Build large() { return {2, 64, 4, 14}; }
  static Build small() { return {1, 16, 1, 12}; }
  uint32_t build_word() const { return bands | (channels << 8) | (lanes << 16) | (log2_max << 20); }
};

using Record = std::array<uint32_t, 16>;

// words 12 to 14 of a measurement record, the channel's shape-monitor state (stat_mon)
using MonWords = std::array<uint32_t, 3>;

// the monitor state of a channel while MON_CTRL.EN is clear and no window has ended: every
// field zero
inline MonWords monitor_quiet() { return MonWords{0, 0, 0}; }

// register answer; known is false where the value depends on timing the model does not follow
struct Answer {
  uint8_t resp = OKAY;
  uint32_t data = 0;
  bool known = true;
};

struct Ring {
  uint32_t base = 0;
  uint32_t size = 0;
  uint32_t wr_index = 0;
  uint32_t rd_index = 0;
  bool enable = false;
  bool stopped = false;
  uint8_t error = 0;
  uint32_t drops = 0;

  bool full() const { return size <= 16 && wr_index - rd_index >= (1u << size); }
  uint64_t entry_addr(uint32_t index) const {
    return static_cast<uint64_t>(base) + 64ull * (index & ((1u << size) - 1));
  }
};

// host window, rings and interrupt status
class HostModel {
 public:
  explicit HostModel(const Build& build) : build_(build) {}

  Build build_;
  Ring ring[3];
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  // IRQ_LEVEL follows the tracking unit's mon_irq, which the test sets
  uint32_t irq_level = 0;
  uint32_t irq_level_en = 0;
  bool soft_reset_busy = false;
  bool load_busy = false;
  bool load_error = false;
  uint8_t load_resp = 0;

  void reset();

  // checks the host interface makes before any register bus request
  static bool refused_early(uint32_t addr, bool write, uint8_t strb, bool soft_reset_holding);

  Answer read(uint32_t addr);
  Answer write(uint32_t addr, uint32_t data, uint8_t strb);

  // hardware events
  void record_visible(unsigned ring_id);
  void record_error(unsigned ring_id, uint8_t resp);
  void record_dropped(unsigned ring_id);
  void event(unsigned bit) { irq_status |= 1u << bit; }
  bool irq() const { return (irq_status & irq_enable) != 0 || (irq_level & irq_level_en) != 0; }
};

// code descriptor of the code generator window
struct CodeDescriptor {
  uint32_t word[8] = {0, 0, 0, 0, 0, 0, 0, 0};

  unsigned kind() const { return word[0] & 1; }
  bool boc() const { return (word[0] >> 1) & 1; }
  unsigned g1_length() const { return ((word[0] >> 4) & 0xF) + 1; }
  unsigned g2_length() const { return ((word[0] >> 8) & 0xF) + 1; }
  unsigned period() const;
  unsigned overlay_length() const { return (word[6] >> 20) & 0x1F; }

  static CodeDescriptor ca(unsigned prn);
};

// chips 0 to period-1 of a descriptor (0 stands for +1), code memory chip n in bit n mod 32 of word n/32
std::vector<uint8_t> code_chips(const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory);

// acquisition generator samples from gen_start (phase: whole chips [47:32], fraction [31:0])
std::vector<uint8_t> acq_code_samples(const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory,
                                      unsigned samples_per_ms, uint64_t phase, size_t count);

// job descriptor in the eight staging words
struct Job {
  uint32_t word[8] = {0, 0, 0, 0, 0, 0, 0, 0};

  unsigned tag() const { return word[0] & 0xFF; }
  unsigned band() const { return (word[0] >> 8) & 3; }
  unsigned rate() const { return (word[0] >> 10) & 1; }
  unsigned source() const { return (word[0] >> 12) & 3; }
  unsigned code() const { return (word[0] >> 16) & 0x3F; }
  bool dwell() const { return (word[0] >> 22) & 1; }
  unsigned handoff_channel() const { return (word[0] >> 24) & 0x3F; }
  bool handoff() const { return (word[0] >> 31) & 1; }
  unsigned ms() const { return (word[1] & 0xF) + 1; }
  unsigned bins() const { return (word[1] >> 8) & 0xFF; }
  unsigned reuse_tag() const { return (word[1] >> 16) & 0xFF; }
  unsigned cfar() const { return word[1] >> 24; }
  unsigned spacing() const { return word[2] & 0xFFFF; }
  int32_t centre() const { return static_cast<int32_t>(word[3]); }
  uint32_t load_addr() const { return word[4]; }
  unsigned load_words() const { return word[5] & 0x1FFF; }

  static Job make(unsigned tag, unsigned band, unsigned rate, unsigned source, unsigned code, unsigned ms,
                  unsigned bins, unsigned spacing, int32_t centre);
};

// status 5 when the job fails a job check, else -1
int job_check(const Job& job, const Build& build);

// the record of a job that ends before its search; words 9 to 11 are left zero
Record early_result(const Job& job, unsigned status, bool reacquisition = false);

// the result words the model predicts for an early result: everything but word 9
uint16_t early_result_mask();

// job queue: one result per job, SLVERR on a full queue, flush
class JobQueueModel {
 public:
  static constexpr unsigned kDepth = 32;
  std::vector<Job> queue;
  std::vector<bool> flushed;
  uint32_t jobs_in = 0;

  // returns the AXI response of a host push
  uint8_t push(const Job& job);
  void flush();
  bool pop(Job& job, bool& was_flushed);

  // a soft reset: the queued jobs, oldest first, each to end with a status 7 result; the
  // queue and its counts are left as the engine reset leaves them
  std::vector<Job> soft_reset();
};

// the result of a job ended by a soft reset: words 0 and 1 as for an early result, word 9 left zero
Record soft_reset_result(const Job& job, bool reacquisition = false);

}  // namespace kgm

namespace kgm {

// reset value of a register as the specification gives it
struct RegisterReset {
  uint32_t addr;
  uint32_t value;
  const char* name;
};

// every register with a stated reset value that does not move without traffic
std::vector<RegisterReset> reset_values(const Build& build);

// offsets of the monitor's registers and of the host's level interrupt, as the interface
// specification gives them; the register test compares the header's names with these
namespace mon {
constexpr uint32_t kIrqLevel = 0x024;
constexpr uint32_t kIrqLevelEn = 0x028;
constexpr uint32_t kCtrl = 0x0A0;
constexpr uint32_t kShift = 0x0A4;
constexpr uint32_t kNoise0 = 0x0A8;
constexpr uint32_t kNoise1 = 0x0AC;
constexpr uint32_t kTol0 = 0x0B0;
constexpr uint32_t kTol1 = 0x0B4;
constexpr uint32_t kLim0Band0 = 0x0B8;
constexpr uint32_t kLim1Band0 = 0x0BC;
constexpr uint32_t kLim0Band1 = 0x0C0;
constexpr uint32_t kLim1Band1 = 0x0C4;
constexpr uint32_t kSel = 0x0C8;
constexpr uint32_t kMetric0 = 0x0CC;
constexpr uint32_t kMetric1 = 0x0D0;
constexpr uint32_t kBase0 = 0x0D4;
constexpr uint32_t kBase1 = 0x0D8;
constexpr uint32_t kState = 0x0DC;
constexpr uint32_t kDistortLo = 0x0E0;
constexpr uint32_t kDistortHi = 0x0E4;
constexpr uint32_t kDistortEnLo = 0x0E8;
constexpr uint32_t kDistortEnHi = 0x0EC;
constexpr uint32_t kStale = 0x0F0;
constexpr uint32_t kOverrun = 0x0F4;
constexpr uint32_t kWindows = 0x0F8;

constexpr uint32_t kCtrlReset = 0x00046280;
constexpr uint32_t kShiftReset = 0x00000404;
constexpr uint32_t kTolReset = 0x03330333;
constexpr uint32_t kLimReset = 0x7FFF7FFF;

// MON_CTRL fields
inline uint32_t ctrl(bool enable, unsigned w, unsigned b, unsigned smooth, unsigned n) {
  return (enable ? 1u : 0u) | ((w & 0xF) << 4) | ((b & 0xF) << 8) | ((smooth & 0xF) << 12) | ((n & 0xFF) << 16);
}
}  // namespace mon

// a writable register: the bits a write keeps and the values it refuses
struct RegisterRule {
  uint32_t addr;
  const char* name;
  uint32_t reset;
  uint32_t mask;
  bool (*refused)(uint32_t value);
};

// the monitor's writable registers in the tracking window and IRQ_LEVEL_EN of the host window
std::vector<RegisterRule> monitor_writable(const Build& build);
// the monitor's read-only registers (and IRQ_LEVEL), every one reset to 0 and refusing writes
std::vector<RegisterReset> monitor_read_only(const Build& build);
// offsets of the monitor that answer an error in this build
std::vector<uint32_t> monitor_missing(const Build& build);

}  // namespace kgm

namespace kgm {

struct Complex {
  int64_t re = 0;
  int64_t im = 0;
};

// the FFT engine: natural-order input, natural-order output X[0..N-1], block exponent
std::vector<Complex> fft_engine(const std::vector<Complex>& input, bool inverse, uint32_t schedule,
                                unsigned& exponent);

// registers of the acquisition window that the search reads
struct AcqSettings {
  uint32_t sched_code = 0;
  uint32_t sched_fwd = 0;
  uint32_t sched_inv = 0;
  uint32_t dwell_factor = 0x30;
};

// the bin sums of a search, the one of the peak's bin and whether that bin was refused
struct SearchTrace {
  std::vector<uint64_t> bin_sums;
  uint64_t peak_bin_sum = 0;
  bool refused = false;
};

// the search, dwell and result words of a completed job on a snapshot in the buffer
Record search_result(const Job& job, const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory,
                     const std::vector<uint8_t>& snapshot, const AcqSettings& settings, SearchTrace* trace = nullptr);

// the words of search_result that the model predicts: all but 9 (cycles) and 15 (handoff block)
uint16_t search_result_mask();

// the chirp stage's window: decimated samples y(n), segment sums c_s split at the code periods
// and the alternates v_s of the decimated samples that hold a boundary
struct ChirpWindow {
  unsigned rate = 0;
  unsigned delay = 0;
  std::vector<Complex> decimated;
  std::vector<Complex> segments;    // c_s, s = 0 to P
  std::vector<Complex> alternates;  // v_s, s = 1 to P
};

// code holds one period of code samples at the job rate
ChirpWindow chirp_window(const std::vector<uint8_t>& snapshot, const std::vector<uint8_t>& code, unsigned rate,
                         uint32_t increment, unsigned delay);

struct ChirpResult {
  bool flip = false;
  unsigned flip_boundary = 0;
  std::vector<int64_t> flip_test;    // t_s of boundaries 1 to P
  std::vector<int64_t> flip_across;  // q_s
  unsigned scale_bits = 0;
  unsigned e_h = 0, e_g = 0, e_i = 0;
  std::vector<Complex> outputs;  // Z(j)
  std::vector<uint32_t> powers;
  unsigned peak = 0;
  int delta = 0;
  int32_t offset = 0;  // fine Doppler less word 3, in 1/256 Hz
};

// flip test, correction, chirp transforms and interpolation of a window of 640 or 256 samples
ChirpResult chirp_transform(const ChirpWindow& window);

}  // namespace kgm

namespace kgm {

// sample flags as the ring keeps them: gap, saturation, blank, settle from bit 0
constexpr unsigned FLAG_GAP = 1, FLAG_SAT = 2, FLAG_BLANK = 4, FLAG_SETTLE = 8;

// flags of one ring sample from its codes; the front end flags codes -8 and +7 as saturated
unsigned sample_flags(uint8_t sample);

// a host start command as the correlator applies it
struct ChannelStart {
  unsigned channel = 0;
  unsigned band = 0;
  unsigned generation = 1;
  uint64_t block = 0;
  uint64_t code_phase = 0;  // whole chips [47:32], fraction [31:0]
  uint32_t code_rate = 0;
  uint32_t carr_phase = 0;
  uint32_t carr_rate = 0;
  unsigned early = 8;
  unsigned very_early = 16;
  unsigned period = 1023;
};

// one correlator channel with constant rates, started at the first sample of its block
class ChannelModel {
 public:
  ChannelModel(const ChannelStart& start, const std::vector<uint8_t>& chips);

  uint64_t start_sample() const { return start_.block << 11; }
  uint64_t code_phase_at(uint64_t sample) const;
  int64_t carrier_phase_at(uint64_t sample) const;

  // dump records closed by the code epochs before sample end; ring holds the ring codes by
  // band sample index
  std::vector<Record> dumps(const std::vector<uint8_t>& ring, uint64_t end) const;

  // the measurement record of a latched report at an epoch
  Record latch(uint64_t epoch_sample, uint32_t epoch_count, bool time_mark, unsigned cn0, unsigned lock,
               const MonWords& monitor = monitor_quiet()) const;

 private:
  ChannelStart start_;
  std::vector<uint8_t> chips_;
};

}  // namespace kgm

namespace kgm {

// front-end settings as the band's registers hold them
struct FeSettings {
  bool dc_enable = true;
  unsigned dc_shift = 16;
  bool blank_enable = false;
  unsigned blank_threshold = 30;
  unsigned blank_holdoff = 0;
  bool agc_enable = false;
  unsigned agc_window = 16;
  uint32_t agc_setpoint = 12;
  unsigned agc_gain = 16;
  unsigned agc_level = 13;
  unsigned agc_manual = 32;
  unsigned hist_window = 16;
};

// one sample of the 8-bit band stream with its flags
struct BandSample {
  int i = 0;
  int q = 0;
  unsigned flags = 0;
};

// the core side of one band's front end, fed with every delivered sample in order
class FrontEndModel {
 public:
  explicit FrontEndModel(const FeSettings& settings);

  // a sample entry with I in bits [3:0] and Q in bits [7:4], and one gap sample
  BandSample sample(uint8_t codes);
  BandSample gap();

  // the histogram window starts with the next non-gap sample
  void start_histogram();

  int32_t dc_i = 0;
  int32_t dc_q = 0;
  unsigned hold = 0;
  uint32_t agc_acc = 32u << 8;
  uint32_t agc_count = 0;
  uint32_t sats = 0;
  uint32_t blanks = 0;
  uint32_t hist_i[16] = {};
  uint32_t hist_q[16] = {};
  bool hist_busy = false;
  bool hist_done = false;
  uint64_t samples = 0;

  unsigned gain_word() const { return agc_acc >> 8; }

 private:
  FeSettings settings_;
  uint32_t agc_window_samples_ = 0;
  uint32_t agc_window_count_ = 0;
  uint32_t agc_window_sats_ = 0;
  uint64_t hist_left_ = 0;

  BandSample process(int level_i, int level_q, bool is_gap, bool saturated);
};

struct ReqSettings {
  unsigned shift = 8;
  bool freeze = false;
  unsigned target = 128;
};

// the canceller's requantizer from the 8-bit stream to 4-bit ring codes
class RequantizerModel {
 public:
  explicit RequantizerModel(const ReqSettings& settings) : settings_(settings) {}

  // ring code byte, I in bits [3:0] and Q in bits [7:4]
  uint8_t code(const BandSample& sample);
  void set_scale(unsigned scale) { acc = (scale & 0xFFF) << 12; }
  unsigned scale() const { return acc >> 12; }

  uint32_t acc = 32u << 12;

 private:
  ReqSettings settings_;
};

// the canceller's registers shared by both notches
struct NotchShared {
  int engage = -7;
  int release = -11;
  unsigned hold = 256;
  unsigned settle = 2048;
};

// one adaptive notch of the canceller, fed with every sample in order
class NotchModel {
 public:
  NotchModel(uint32_t ctrl, const NotchShared& shared) : ctrl_(ctrl), shared_(shared) {}

  // steps 1 to 8 of one sample: x is the filter input, p the pass input with the flags
  void filter(const BandSample& x, const BandSample& p, BandSample& out, BandSample& shadow);
  // depth and hysteresis from the band's floor after the sample, when the estimators moved;
  // previous_open: for notch 1, notch 0 is engaged, disabled or bypassed after the same sample
  void decide(uint32_t floor, bool previous_open);

  bool enabled() const { return ctrl_ & 1; }
  bool open_for_next() const { return engaged || !enabled() || (ctrl_ & 4); }
  uint32_t status() const;
  int32_t frequency() const;

  int64_t z_i = 0, z_q = 0;
  int64_t z1_i = 0, z1_q = 0;
  int64_t u_i = 0, u_q = 0;
  uint32_t n = 0;
  uint32_t a = 0;
  bool updated = false;
  unsigned count = 0;
  bool engaged = false;
  uint32_t settle = 0;
  int depth = 0;
  unsigned engages = 0;
  unsigned releases = 0;

 private:
  uint32_t ctrl_;
  NotchShared shared_;
};

// one sample through both notches of a band, notch 1 on the shadow output of notch 0; floor is
// the band's residual floor F
BandSample notch_cascade(NotchModel& notch0, NotchModel& notch1, uint32_t& floor, const BandSample& in);

// the 8-bit stream and the ring codes of a band from its delivered sample bytes
struct BandStream {
  std::vector<BandSample> stream;
  std::vector<uint8_t> codes;
  std::vector<uint8_t> flags;
};
// with notches, the stream and the requantizer take the output of notch 1
BandStream band_stream(const std::vector<uint8_t>& delivered, FrontEndModel& fe, RequantizerModel& requantizer,
                       NotchModel* notch0 = nullptr, NotchModel* notch1 = nullptr);

// the resampler's capture of 65,536 snapshot samples from band sample first on
struct Capture {
  std::vector<uint8_t> snapshot;
  std::vector<uint8_t> flags;
  uint64_t origin = 0;  // band sample index in [63:16], fraction in [15:0]
  uint32_t ms_flags_lo = 0;
  uint32_t ms_flags_hi = 0;
  uint32_t clip_count = 0;
};

// carrier rate word of a capture job's centre Doppler in Hz
uint32_t centre_rate_word(int32_t hz);

// band samples a capture at the rate reads from its first sample on
size_t capture_span(unsigned rate);

Capture capture(const std::vector<BandSample>& stream, uint64_t first, unsigned rate, uint32_t freq, uint32_t scale);

// the resampler's stages, exposed for the model's own check
void mixer(int i, int q, uint32_t phase, int& mi, int& mq);
int farrow(int a, int b, int c, int d, unsigned mu);

}  // namespace kgm

namespace kgm {

// the tracking unit's registers
struct TrkSettings {
  uint32_t ctrl = 0x8;
  uint32_t mode = 0x01F40064;
  unsigned pli_shift = 5;
  int32_t pli_on = 0x80000;
  int32_t pli_off = 0x40000;
  uint32_t cn0_ctrl = 0x307;
  int32_t cn0_offset = 7680;
  uint32_t cn0_thresh = 0x1E002000;
  uint32_t bitsync = 0x30A;
  // K1, K2, K3, KF1, KF2, KD1, KD2
  uint32_t coef[7] = {};
};

// the configuration record of a start
struct TrkConfig {
  unsigned band = 0;
  uint32_t code_rate = 0;
  uint32_t carr_rate = 0;
  uint32_t aiding = 0;
};

struct CordicOut {
  int64_t x = 0;
  int64_t y = 0;
  uint32_t z = 0;
};

CordicOut cordic_vector(int64_t x, int64_t y, unsigned iterations = 20);
CordicOut cordic_rotate(int64_t x, int64_t y, uint32_t angle);

// normalized early minus late in 2^-15, the log of step 14 and the loop term of step 6
int32_t early_minus_late(int64_t early, int64_t late);
int64_t trk_log(uint64_t x);
int64_t loop_term(int32_t x, uint32_t coef);
// the C/N0 of a window from its moments m2 and m4 (step 13), 1/256 dB-Hz
unsigned cn0_estimate(int64_t m2, int64_t m4, int32_t offset);

// the values one dump produced, for the model's own check
struct TrkTrace {
  unsigned shift = 0;
  uint32_t theta = 0;
  int64_t mag_p = 0, mag_e = 0, mag_l = 0;
  int32_t ep16 = 0, ef16 = 0, d16 = 0;
  bool fll_valid = false;
  int32_t pli = 0;
  bool window_end = false;
  uint32_t cn0 = 0;
};

// one channel's loops from its start, fed with every dump taken
class TrackingChannel {
 public:
  TrackingChannel(const TrkSettings& settings, const TrkConfig& config);

  struct Update {
    uint32_t code_rate = 0;
    uint32_t carr_rate = 0;
    uint16_t tag = 0;
    bool stop = false;
  };
  Update dump(const Record& dump);

  // lock flags byte and C/N0 of the channel status
  unsigned lock_flags() const;
  unsigned cn0() const { return cn0_; }
  bool tracking() const { return tracking_; }

  TrkTrace trace;

 private:
  TrkSettings settings_;
  TrkConfig config_;
  uint64_t c1_, c2_ = 0, cd_ = 0;
  uint32_t theta_prev_ = 0;
  uint32_t k_prev_ = 0;
  bool has_prev_ = false;
  int32_t pli_ = 0;
  bool pll_mode_ = false;
  unsigned mode_count_ = 0;
  bool phase_lock_ = false;
  bool slip_ = true;
  unsigned bins_[20] = {};
  bool bit_sync_ = false;
  unsigned window_count_ = 0;
  int s_ref_ = 0;
  uint64_t m2_ = 0, m4_ = 0;
  unsigned cn0_ = 0;
  bool cn0_valid_ = false;
  bool code_lock_ = false;
  unsigned loss_count_ = 0;
  bool lost_ = false;
  bool tracking_ = true;
};

// a correlator channel as its lanes serve it, with the tracking unit's updates applied at
// epoch k + 1 of a dump with count k
struct LaneStart {
  unsigned channel = 0;
  unsigned band = 0;
  unsigned generation = 1;
  uint64_t block = 0;
  uint64_t code_phase = 0;  // whole chips [47:32], fraction [31:0]
  uint32_t code_rate = 0;
  uint32_t carr_phase = 0;
  uint32_t carr_rate = 0;
  unsigned early = 8;
  unsigned very_early = 16;
  unsigned overlay_phase = 0;
};

struct Latch {
  uint64_t sample = 0;
  uint64_t code_phase = 0;
  uint64_t carr_phase = 0;
  uint32_t code_rate = 0;
  uint32_t carr_rate = 0;
  uint32_t periods = 0;
  // dumps closed at or before the epoch sample, and the sample of the last one
  size_t dumps_before = 0;
  uint64_t last_dump_sample = 0;
};

struct LaneRun {
  std::vector<Record> dumps;
  std::vector<Latch> latches;
};

// lock flags and C/N0 after each dump
struct TrackingLog {
  std::vector<unsigned> lock_after;
  std::vector<unsigned> cn0_after;
};

// an NCO update for the dump just formed: the rates and the tag of the update slot
struct LaneUpdate {
  uint32_t code_rate = 0;
  uint32_t carr_rate = 0;
  uint16_t tag = 0;
};

// called with every dump as it is formed; returns true when it writes the update slot
using DumpHandler = std::function<bool(const Record& dump, LaneUpdate& update)>;

// codes and flags are indexed by band sample; dumps close before sample end
LaneRun lane_run(const LaneStart& start, const CodeDescriptor& desc, const std::vector<uint32_t>& code_memory,
                 const std::vector<uint8_t>& codes, const std::vector<uint8_t>& flags, uint64_t end,
                 const std::vector<uint64_t>& latch_samples, const DumpHandler& handler);

// a handler that runs the tracking unit's arithmetic and keeps its flags after each dump
DumpHandler tracking_handler(TrackingChannel& tracking, TrackingLog& log);

// the measurement record of a latched report
Record measurement(const LaneStart& start, const Latch& latch, uint32_t epoch_count, bool time_mark, unsigned cn0,
                   unsigned lock, const MonWords& monitor = monitor_quiet());

}  // namespace kgm
