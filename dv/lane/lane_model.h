// Reference models of the lane units

#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <vector>

namespace lane {

// Channel states and event codes, as in the shared package
enum State : int { kOff = 0, kSearch = 1, kTiming = 2, kTrack = 3, kFrame = 4, kDrain = 5 };
enum EventCode : int { kTimingDone = 1, kNoTiming = 2, kLossOfLock = 3 };

constexpr int kChannels = 32;
constexpr int kSamplesPerSymbol = 16;

// One slot on the tap bus, with the token fields that the lane reads
struct Tap {
  int channel = 0;
  uint32_t epoch = 0;
  int state = kOff;
  bool first = false;
  uint32_t frame = 0;
  int rate = 5;
  int timing_block = 3;
  int loop_kp = 5;
  int loop_ki = 9;
  int timing_gain = 6;
  int lock_windows = 4;
  uint32_t nco_word = 0;
  int timing_offset = 0;
  uint64_t stamp = 0;
  bool track_valid = false;
  int xi = 0;
  int xq = 0;
  int gain = 48;  // AGC gain in force at the tracking sample, 0.5 dB steps

  // Antenna B on lane 1 and the combining fields; the defaults are those of the A setting
  int antenna = 0;
  int combine_span = 0;
  int lane_weighted = 1;
  int lane_shift0 = 0;
  int lane_shift1 = 0;
  bool lane1_valid = false;
  int lane1_gain = 48;
  int yi = 0;
  int yq = 0;
};

struct Event {
  int code = 0;
  int channel = 0;
  uint32_t epoch = 0;
  uint32_t frame = 0;
  uint64_t data = 0;
  uint32_t aux = 0;
};

struct Symbol {
  int channel = 0;
  uint32_t epoch = 0;
  int soft = 0;
  uint32_t frame = 0;
  uint64_t stamp = 0;
  uint32_t loop_word = 0;
  uint32_t esn0 = 0;
  bool locked = false;
};

// Arithmetic helpers
inline int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  const int64_t low = -(int64_t(1) << (bits - 1));
  return std::min(high, std::max(low, value));
}

inline int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

// Round to nearest, halves up
inline int64_t round_shift(int64_t value, int shift) {
  return floor_shift(value + (int64_t(1) << (shift - 1)), shift);
}

// Carrier loop gains of a symbol, narrowed in FRAME
inline int frame_loop_kp(const Tap& tap) {
  return tap.state == kFrame ? std::min(tap.loop_kp + 1, 15) : tap.loop_kp;
}

inline int frame_loop_ki(const Tap& tap) {
  return tap.state == kFrame ? std::min(tap.loop_ki + 2, 15) : tap.loop_ki;
}

inline int leading_one(uint64_t value) {
  int position = 0;
  while (value >> (position + 1)) {
    ++position;
  }
  return position;
}

// ---------------------------------------------------------------------------
// Timing search
// ---------------------------------------------------------------------------

// The test passes when the best offset exceeds the mean of the 16 by 21/16,
// that is 256 x best > 21 x sum, once the sum holds at least three blocks
struct TsrchParams {
  int contrast_num = 21;
  int min_blocks = 3;
};

constexpr int kSettleSamples = 16;
constexpr int kBlockSamples = 64;
constexpr int kRingBlocks = 8;
constexpr int kNoTimingSamples = 96 * kSamplesPerSymbol;
constexpr int kEnergyShift = 6;

class TsrchModel {
 public:
  explicit TsrchModel(TsrchParams params = TsrchParams()) : params_(params) {}

  void reset() {
    for (auto& channel : channels_) {
      channel.searching = false;
      channel.fresh = false;
    }
  }

  void slot(const Tap& tap, std::vector<Event>& events) {
    Channel& ch = channels_[tap.channel];
    if (tap.first) {
      ch.searching = (tap.state == kTiming);
      ch.fresh = (tap.state == kTiming);
    }
    if (!(tap.track_valid && tap.state == kTiming && ch.searching)) {
      return;
    }
    if (ch.fresh) {
      ch.fresh = false;
      ch.n = 0;
      ch.yi = 0;
      ch.yq = 0;
      ch.best = 0;
      ch.best_offset = 0;
      ch.sum = 0;
    }
    sample(ch, tap, events);
  }

 private:
  struct Offset {
    int hist_i = 0;
    int hist_q = 0;
    int64_t partial = 0;
    int64_t total = 0;
    std::array<int64_t, kRingBlocks> ring{};
  };
  struct Channel {
    bool searching = false;
    bool fresh = false;
    int n = 0;
    int64_t yi = 0;
    int64_t yq = 0;
    int64_t best = 0;
    int best_offset = 0;
    int64_t sum = 0;
    std::array<Offset, kSamplesPerSymbol> offsets{};
  };

  void sample(Channel& ch, const Tap& tap, std::vector<Event>& events) {
    const int k = ch.n & 15;
    Offset& off = ch.offsets[k];

    // Slide the 16-sample sum
    const int old_i = ch.n >= 16 ? off.hist_i : 0;
    const int old_q = ch.n >= 16 ? off.hist_q : 0;
    ch.yi += tap.xi - old_i;
    ch.yq += tap.xq - old_q;
    off.hist_i = tap.xi;
    off.hist_q = tap.xq;

    bool done = false;
    if (ch.n >= kSettleSamples) {
      const int64_t ri = floor_shift(ch.yi, 4);
      const int64_t rq = floor_shift(ch.yq, 4);
      const int64_t energy = (ri * ri + rq * rq) >> kEnergyShift;
      const int position = (ch.n - kSettleSamples) & (kBlockSamples - 1);
      const int block = (ch.n - kSettleSamples) / kBlockSamples;
      const int64_t partial = position < 16 ? energy : off.partial + energy;
      off.partial = partial;
      if (position >= kBlockSamples - 16) {
        const int blocks_in_sum = 2 * (tap.timing_block + 1);
        const int64_t oldest = block >= blocks_in_sum ? off.ring[(block - blocks_in_sum) & 7] : 0;
        const int64_t total = (block == 0 ? 0 : off.total) + partial - oldest;
        off.ring[block & 7] = partial;
        off.total = total;
        if (k == 0) {
          ch.best = total;
          ch.best_offset = 0;
          ch.sum = total;
        } else {
          if (total > ch.best) {
            ch.best = total;
            ch.best_offset = k;
          }
          ch.sum += total;
        }
        if (k == 15 && block + 1 >= params_.min_blocks &&
            (ch.best << 8) > int64_t(params_.contrast_num) * ch.sum) {
          events.push_back(make_event(tap, kTimingDone, ch.best_offset));
          done = true;
        }
      }
    }
    if (!done && ch.n == kNoTimingSamples - 1) {
      events.push_back(make_event(tap, kNoTiming, 0));
      done = true;
    }
    if (done) {
      ch.searching = false;
    }
    ch.n += 1;
  }

  static Event make_event(const Tap& tap, int code, uint32_t aux) {
    Event event;
    event.code = code;
    event.channel = tap.channel;
    event.epoch = tap.epoch;
    event.frame = tap.frame;
    event.aux = aux;
    return event;
  }

  TsrchParams params_;
  std::array<Channel, kChannels> channels_{};
};

// ---------------------------------------------------------------------------
// Tracker
// ---------------------------------------------------------------------------

constexpr int kTentativeOffset = 15;
constexpr int kNormBits = 8;          // a symbol at the mean amplitude reads 256
constexpr int kNormW = 12;            // normalised values saturate to 12 bits
constexpr int kAmplitudeShift = 4;    // amplitude average, 16 symbols
constexpr int kMomentWeightMax = 1024;  // Es/N0 moments: running mean, then 1,024 symbols
constexpr int kMomentCountMax = 1023;
constexpr int kMuFraction = 18;       // fraction bits of the first moment
constexpr int kM2Fraction = 12;       // and of the second
constexpr int kRootFraction = 8;      // of the first moment as it is squared
constexpr int kLossStart = 1152;      // each side's transition loss at the start, 4.5 in 1/256
constexpr int kLossW = 15;            // the losses are signed 15-bit values
constexpr int kLossStep = 7;          // a loss moves by 2^-6 of the residual a symbol
constexpr int kDeadBand = 4;          // timing errors within +/-4 do not move the slip accumulator
constexpr int kMomentHoldoff = 48;     // symbols before the moments start
constexpr int kLockWindow = 32;       // symbols per lock window
constexpr int kTimingShift = 4;       // slip threshold is 2^(timing_gain + 4)
constexpr int kGainStepMax = 16;      // largest gain change applied at one sample, in 0.5 dB steps
constexpr int kGainFraction = 14;     // fraction bits of the gain ratio
constexpr int kPromptW = 22;
constexpr int kAmpW = 22;

// Amplitude ratio of a gain change, 10^(delta / 40) with 14 fraction bits, for
// delta = -16 to 16
inline int64_t gain_ratio_entry(int delta) {
  return std::llround(std::pow(10.0, delta / 40.0) * (1 << kGainFraction));
}

// Quarter-wave cosine, 32767 cos(2 pi j / 1024) for j = 0 to 256
inline int cosine_entry(int j) {
  return int(std::lround(32767.0 * std::cos(2.0 * M_PI * j / 1024.0)));
}

// Reciprocal mantissa, 2^21 / (64 + j) rounded, for j = 0 to 63
inline int recip_entry(int j) { return ((1 << 22) / (64 + j) + 1) / 2; }

// 1 / value = mantissa x 2^-(15 + exponent)
struct Recip {
  int64_t mantissa;
  int exponent;
};

inline Recip reciprocal(uint64_t value) {
  const uint64_t a = std::max<uint64_t>(value, 1);
  const int e = leading_one(a);
  const int j = int(((a << 6) >> e) & 63);
  return Recip{recip_entry(j), e};
}

// Slip accumulator after a timing error: it leaks by 2^-gain and takes the error outside the
// dead band
inline int64_t slip_accumulate(int64_t acc, int64_t error, int gain) {
  const int64_t step = error > kDeadBand ? error - kDeadBand : (error < -kDeadBand ? error + kDeadBand : 0);
  return acc + step - floor_shift(acc, gain);
}

// Transition losses on the leading and the trailing side of a symbol, with 8 fraction bits
struct TransitionLosses {
  int64_t lead = kLossStart;
  int64_t trail = kLossStart;
};

// Moment value of the held symbol with its sides' losses added back, with one fraction bit, and
// while the moments run one least-squares step of each loss against the residual from 256
inline int64_t learn_losses(TransitionLosses& losses, int64_t held_abs, bool lead, bool trail,
                            bool learn) {
  const int64_t value = 2 * held_abs + (lead ? floor_shift(losses.lead, kLossStep) : 0) +
                        (trail ? floor_shift(losses.trail, kLossStep) : 0);
  if (!learn) {
    return std::max<int64_t>(0, value);
  }
  const int64_t residual = 512 * (held_abs - 256) + (lead ? losses.lead : -losses.lead) +
                           (trail ? losses.trail : -losses.trail);
  losses.lead = saturate(losses.lead + floor_shift((lead ? -residual : residual) + 64, kLossStep), kLossW);
  losses.trail = saturate(losses.trail + floor_shift((trail ? -residual : residual) + 64, kLossStep), kLossW);
  return std::max<int64_t>(0, value);
}

// One step of an Es/N0 moment towards x, weighed by about 1 / n with n = min(count + 1, 1,024):
// 2^-e times 1, 3/4, 5/8 or 9/16 by the two bits of n below its leading one
inline int64_t moment_step(int64_t moment, int64_t x, int count) {
  const int n = std::min(count + 1, kMomentWeightMax);
  const int e = leading_one(uint64_t(n));
  const int j = (e >= 2 ? n >> (e - 2) : n << (2 - e)) & 3;
  const int64_t d = x - moment;
  auto term = [d](int shift) { return floor_shift(d + (int64_t(1) << (shift - 1)), shift); };
  switch (j) {
    case 0: return moment + term(e);
    case 1: return moment + term(e) - term(e + 2);
    case 2: return moment + term(e + 1) + term(e + 3);
    default: return moment + term(e + 1) + term(e + 4);
  }
}

struct TrkParams {
  int tentative_offset = kTentativeOffset;
};

class TrkModel {
 public:
  explicit TrkModel(TrkParams params = TrkParams()) : params_(params) {
    for (int j = 0; j <= 256; ++j) {
      cosine_[j] = cosine_entry(j);
    }
  }

  void reset() {
    for (auto& channel : channels_) {
      channel.armed = false;
      channel.fresh = false;
      channel.retime = false;
    }
  }

  void slot(const Tap& tap, std::vector<Symbol>& symbols, std::vector<Event>& events) {
    Channel& ch = channels_[tap.channel];
    if (tap.first) {
      if (tap.state == kTiming) {
        ch.armed = true;
        ch.fresh = true;
        ch.retime = false;
      } else if (tap.state == kTrack) {
        ch.retime = true;
      } else if (tap.state != kFrame) {
        ch.armed = false;
      }
    }
    const bool lane_state = tap.state == kTiming || tap.state == kTrack || tap.state == kFrame;
    if (!(tap.track_valid && lane_state && ch.armed)) {
      return;
    }
    if (ch.fresh) {
      ch.ctx = Context();
      ch.ctx.gain = tap.gain;
      ch.ctx.last = 15;
      ch.ctx.count = (15 - ((params_.tentative_offset - 0) & 15)) & 31;
    }
    const bool retime = ch.retime && tap.state == kTrack;
    ch.fresh = false;
    if (tap.state == kTrack) {
      ch.retime = false;
    }
    sample(ch.ctx, tap, retime, symbols, events);
  }

  // Symbols whose moments took the longest average's weight
  uint64_t longest_average_symbols() const { return longest_average_symbols_; }

  // Learned transition losses that reached a limit of their 15 bits
  uint64_t loss_limits() const { return loss_limits_; }

  // Derotate a sample by the loop phase
  void rotate(uint32_t phase, int xi, int xq, int64_t& ri, int64_t& rq) const {
    const int index = int(phase >> 22);
    const int quadrant = index >> 8;
    const int j = index & 255;
    const int c0 = cosine_[j];
    const int s0 = cosine_[256 - j];
    int c = 0;
    int s = 0;
    switch (quadrant) {
      case 0: c = c0; s = s0; break;
      case 1: c = -s0; s = c0; break;
      case 2: c = -c0; s = -s0; break;
      default: c = s0; s = -c0; break;
    }
    ri = round_shift(int64_t(xi) * c + int64_t(xq) * s, 15);
    rq = round_shift(int64_t(xq) * c - int64_t(xi) * s, 15);
  }

 private:
  struct Context {
    uint32_t phase = 0;
    int32_t freq = 0;
    int m = 0;          // sample index mod 16
    int count = 0;      // sample index within the symbol
    int last = 15;      // index of the symbol's last sample
    int64_t pi = 0;
    int64_t pq = 0;
    int64_t early = 0;
    int64_t late = 0;
    int64_t boundary = 0;
    bool boundary_valid = false;
    bool decision_valid = false;
    bool decision = false;  // true for a negative symbol
    bool partial = false;
    bool amp_valid = false;
    int64_t amp = 0;
    bool moments_valid = false;
    int moment_count = 0;
    int64_t mu = 0;
    int64_t m2 = 0;
    int64_t held_abs = 0;   // |Re| of the previous symbol, weighed one symbol late
    bool held_lead = false;  // a transition before it
    TransitionLosses losses;
    int64_t timing_acc = 0;
    int lock_count = 0;
    int64_t lock_sum = 0;
    int64_t mag_sum = 0;
    int fail_count = 0;
    bool locked = false;
    bool lol_sent = false;
    int gain = 48;  // AGC gain that the raw sums and the amplitude are in
  };
  struct Channel {
    bool armed = false;
    bool fresh = false;
    bool retime = false;
    Context ctx;
  };

  void sample(Context& c, const Tap& tap, bool retime, std::vector<Symbol>& symbols,
              std::vector<Event>& events) {
    const bool tracking = tap.state == kTrack || tap.state == kFrame;

    // Adopt the found boundary
    if (retime) {
      c.count = (15 - ((tap.timing_offset - c.m) & 15)) & 31;
      c.last = 15;
      c.pi = 0;
      c.pq = 0;
      c.partial = true;
      c.boundary_valid = false;
      c.decision_valid = false;
      c.timing_acc = 0;
      c.lock_count = 0;
      c.lock_sum = 0;
      c.mag_sum = 0;
      c.fail_count = 0;
      c.lol_sent = false;
      c.moments_valid = false;
      c.moment_count = 0;
    }

    int64_t ri = 0;
    int64_t rq = 0;
    rotate(c.phase, tap.xi, tap.xq, ri, rq);

    // Prompt, early and late sums
    const int64_t pi = c.pi + ri;
    const int64_t pq = c.pq + rq;
    const bool dump = c.count == c.last;
    if (c.count == c.last - 1) {
      c.early = ri;
    } else if (dump) {
      c.early += ri;
    }
    if (c.count == 0) {
      c.late = ri;
    } else if (c.count == 1) {
      c.late += ri;
    }
    const bool boundary_done = c.count == 2;

    uint32_t phase_next = c.phase + uint32_t(c.freq);
    int32_t freq_next = c.freq;
    int next_last = c.last;

    if (dump && !c.partial) {
      const bool negative = pi < 0;
      const int64_t abs_i = std::llabs(pi);
      const int64_t abs_q = std::llabs(pq);
      const int64_t magnitude = std::max(abs_i, abs_q) + (std::min(abs_i, abs_q) >> 1);
      const int64_t amp_use = c.amp_valid ? c.amp : magnitude;
      const Recip r = reciprocal(uint64_t(amp_use));
      const int shift = r.exponent + 15 - kNormBits;
      const int64_t re_n = saturate(floor_shift(pi * r.mantissa, shift), kNormW);
      const int64_t im_n = saturate(floor_shift(pq * r.mantissa, shift), kNormW);
      const int64_t z_n = saturate(floor_shift(c.boundary * r.mantissa, shift), kNormW);

      // Es/N0 from the moments so far: mean |Re|^2 over twice the variance of |Re|
      uint32_t esn0 = 0;
      if (c.moments_valid) {
        const int64_t root = c.mu >> (kMuFraction - kRootFraction);
        const int64_t square = root * root;
        const int64_t variance = (c.m2 << (2 * kRootFraction - kM2Fraction)) - square;
        if (variance <= 0) {
          esn0 = 0xffff;
        } else {
          // The squared mean is scaled by 67/64 for the noise of the amplitude average and of the
          // learned losses
          const Recip r2 = reciprocal(uint64_t(variance));
          const int64_t value = ((square + (square >> 5) + (square >> 6)) * r2.mantissa) >> (r2.exponent + 8);
          esn0 = uint32_t(std::min<int64_t>(value, 0xffff));
        }
      }

      // Carrier loop
      const int64_t carrier_error = negative ? -im_n : im_n;
      const int64_t phase_step = (carrier_error << 24) >> frame_loop_kp(tap);
      const int64_t freq_step = (carrier_error << 20) >> frame_loop_ki(tap);
      phase_next += uint32_t(phase_step);
      freq_next = int32_t(saturate(int64_t(c.freq) + freq_step, 32));

      // Early-late timing at a transition
      next_last = 15;
      if (tracking) {
        if (c.decision_valid && c.boundary_valid && negative != c.decision) {
          const int64_t timing_error = c.decision ? -z_n : z_n;
          const int64_t threshold = int64_t(1) << (tap.timing_gain + kTimingShift);
          const int64_t acc = slip_accumulate(c.timing_acc, timing_error, tap.timing_gain);
          if (acc >= threshold) {
            next_last = 16;
            c.timing_acc = 0;
          } else if (acc <= -threshold) {
            next_last = 14;
            c.timing_acc = 0;
          } else {
            c.timing_acc = acc;
          }
        }
      }
      const bool trail = c.decision_valid && negative != c.decision;
      c.boundary_valid = false;
      c.decision = negative;
      c.decision_valid = true;

      // Amplitude and moments
      c.amp = c.amp_valid ? c.amp + floor_shift(abs_i - c.amp, kAmplitudeShift) : magnitude;
      c.amp_valid = true;
      const int64_t abs_re = std::llabs(re_n);
      const int64_t abs_im = std::llabs(im_n);
      // The previous symbol with its sides' losses added back. The losses restart as the moments
      // start and are learned only from the symbols that enter them.
      const bool moments_start = !c.moments_valid && c.moment_count >= kMomentHoldoff;
      if (moments_start) {
        c.losses = TransitionLosses();
      }
      const int64_t value = learn_losses(c.losses, c.held_abs, c.held_lead, trail,
                                         moments_start || c.moments_valid);
      const int64_t loss_high = (int64_t(1) << (kLossW - 1)) - 1;
      for (const int64_t loss : {c.losses.lead, c.losses.trail}) {
        loss_limits_ += loss == loss_high || loss == -loss_high - 1;
      }
      c.held_abs = abs_re;
      c.held_lead = trail;
      if (c.moments_valid) {
        if (c.moment_count == kMomentCountMax) {
          ++longest_average_symbols_;
        }
        // Weigh the new symbol by about 1 / (count + 1), at least 1/1,024
        c.mu = moment_step(c.mu, value << (kMuFraction - 1), c.moment_count);
        c.m2 = moment_step(c.m2, (value * value) << (kM2Fraction - 2), c.moment_count);
        c.moment_count = std::min(c.moment_count + 1, kMomentCountMax);
      } else if (c.moment_count < kMomentHoldoff) {
        // Wait for the amplitude average to settle, so its transient stays out of the moments
        c.moment_count += 1;
      } else {
        c.mu = value << (kMuFraction - 1);
        c.m2 = (value * value) << (kM2Fraction - 2);
        c.moments_valid = true;
        c.moment_count = 1;
      }

      // Lock detector
      c.lock_sum += abs_re - abs_im;
      c.mag_sum += abs_re + abs_im;
      c.lock_count += 1;
      if (c.lock_count == kLockWindow) {
        const bool good = 4 * c.lock_sum > c.mag_sum;
        c.locked = good;
        if (tracking) {
          c.fail_count = good ? 0 : std::min(c.fail_count + 1, 15);
          if (!good && tap.lock_windows != 0 && c.fail_count >= tap.lock_windows && !c.lol_sent) {
            Event event;
            event.code = kLossOfLock;
            event.channel = tap.channel;
            event.epoch = tap.epoch;
            event.frame = tap.frame;
            events.push_back(event);
            c.lol_sent = true;
          }
        }
        c.lock_count = 0;
        c.lock_sum = 0;
        c.mag_sum = 0;
      }

      // Soft symbol
      if (tracking) {
        Symbol symbol;
        symbol.channel = tap.channel;
        symbol.epoch = tap.epoch;
        symbol.soft = int(std::min<int64_t>(7, std::max<int64_t>(-8, floor_shift(re_n, 6))));
        symbol.frame = tap.frame;
        symbol.stamp = tap.stamp;
        const int rate = std::min(tap.rate, 5);
        symbol.loop_word = tap.nco_word + uint32_t(int32_t(freq_next) >> (7 - rate));
        symbol.esn0 = esn0;
        symbol.locked = c.locked;
        symbols.push_back(symbol);
      }
    }

    if (boundary_done) {
      c.boundary = c.early + c.late;
      c.boundary_valid = true;
    }
    if (dump) {
      c.pi = 0;
      c.pq = 0;
      c.partial = false;
      c.count = 0;
      c.last = next_last;
    } else {
      c.pi = pi;
      c.pq = pq;
      c.count += 1;
      // Bring the prompt and the amplitude to a new AGC gain. A symbol end leaves
      // the change to the next sample, and a change of more than 16 steps is
      // finished on the samples after this one.
      if (tap.gain != c.gain) {
        const int delta = std::max(-kGainStepMax, std::min(kGainStepMax, tap.gain - c.gain));
        const int64_t ratio = gain_ratio_entry(delta);
        // The prompt saturates one bit short of its width, so the samples still to come cannot
        // carry it over
        c.pi = saturate(floor_shift(c.pi * ratio, kGainFraction), kPromptW - 1);
        c.pq = saturate(floor_shift(c.pq * ratio, kGainFraction), kPromptW - 1);
        c.amp = std::min(floor_shift(c.amp * ratio, kGainFraction), (int64_t(1) << kAmpW) - 1);
        c.gain += delta;
      }
    }
    c.phase = phase_next;
    c.freq = freq_next;
    c.m = (c.m + 1) & 15;
  }

  TrkParams params_;
  uint64_t longest_average_symbols_ = 0;
  uint64_t loss_limits_ = 0;
  std::array<int, 257> cosine_{};
  std::array<Channel, kChannels> channels_{};
};

}  // namespace lane
