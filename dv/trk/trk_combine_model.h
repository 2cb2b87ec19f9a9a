// Tracker model with the lane combiner

#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <vector>

#include "../lane/lane_model.h"

namespace trk {

using lane::floor_shift;
using lane::leading_one;
using lane::Recip;
using lane::reciprocal;
using lane::saturate;

constexpr int kAntennaA = 0;
constexpr int kAntennaB = 1;
constexpr int kAntennaCombined = 2;

// Combiner constants, as in wr_trk_pkg
constexpr int kEstimateFraction = 12;   // fraction bits of the channel estimates
constexpr int kVarianceFraction = 4;    // and of the noise variances
constexpr int kEstimateW = 36;
constexpr int kVarianceW = 50;
constexpr int kErrorSquareW = 46;
constexpr int kUnitLog2 = 15;           // a combined symbol reads 2^15
constexpr int kShareFraction = 8;       // fraction bits of S
constexpr int kSnrMaxLog2 = 12;         // S saturates near 2^12
constexpr int kEstimateHold = 8;        // symbols before a lane is weighted
constexpr int kEstimateMin = 4;         // minimum |h| in prompt units
constexpr int kVarianceMin = 4;         // minimum variance in prompt units squared
constexpr int kCountMax = 4095;
constexpr int kWeightOffset = 8;        // offset of w' = W' x 2^(sh - e_i - e_s + 12)
constexpr int kPromptMax = (1 << 21) - 1;
constexpr int kSpanBase = 4;
constexpr int kShareAverageFraction = 10;  // fraction bits of the averaged S for B share
constexpr int kShareShiftMax = 8;           // B share averages S over up to 256 symbols
constexpr int kShareCountMax = 1023;

// Power ratio of a gain change, 10^(delta / 20) with 14 fraction bits
inline int64_t power_ratio_entry(int delta) {
  return std::llround(std::pow(10.0, delta / 20.0) * (1 << lane::kGainFraction));
}

// Arctangent of t / 256 for t = 0 to 256, in 1/1,024 of a cycle
inline int arctan_entry(int t) {
  return int(std::lround(std::atan(t / 256.0) * 1024.0 / (2.0 * M_PI)));
}

struct Tap2 {
  lane::Tap tap;
  int antenna = kAntennaA;
  int span = 0;
  bool lane1_valid = false;
  int x1i = 0;
  int x1q = 0;
  int gain1 = 48;
};

struct Symbol2 {
  lane::Symbol symbol;
  int b_share = 0;
};

// Observations of the combiner for the tests
struct CombineStats {
  uint64_t both_weighted = 0;
  uint64_t switches = 0;
  uint64_t absent_symbols = 0;
  uint64_t below_minimum = 0;
  uint64_t restarts = 0;
  uint64_t magnitude_steps = 0;  // estimate steps whose part along the estimate was cut
  uint64_t weights_scaled = 0;   // symbol ends with a weight brought to a new lane gain
  uint64_t weights_limited = 0;  // and with the gain change beyond 16 steps
  uint64_t prompt_high[2] = {};  // weighed sums past the combined prompt's limits, real and
  uint64_t prompt_low[2] = {};   // imaginary rails
};

class CombModel {
 public:
  CombModel() {
    for (int j = 0; j <= 256; ++j) {
      cosine_[j] = lane::cosine_entry(j);
      arctan_[j] = arctan_entry(j);
    }
  }

  void reset() {
    for (auto& channel : channels_) {
      channel.armed = false;
      channel.fresh = false;
      channel.retime = false;
    }
  }

  const CombineStats& stats() const { return stats_; }
  int reference(int channel) const { return channels_[channel].est.ref; }

  void slot(const Tap2& in, std::vector<Symbol2>& symbols, std::vector<lane::Event>& events) {
    const lane::Tap& tap = in.tap;
    Channel& ch = channels_[tap.channel];
    if (tap.first) {
      if (tap.state == lane::kTiming) {
        ch.armed = true;
        ch.fresh = true;
        ch.retime = false;
      } else if (tap.state == lane::kTrack) {
        ch.retime = true;
      } else if (tap.state != lane::kFrame) {
        ch.armed = false;
      }
    }
    const bool lane_state =
        tap.state == lane::kTiming || tap.state == lane::kTrack || tap.state == lane::kFrame;
    if (!(tap.track_valid && lane_state && ch.armed)) {
      return;
    }
    if (ch.fresh) {
      ch.ctx = Context();
      ch.ctx.gain = tap.gain;
      ch.ctx.gain1 = in.gain1;
      ch.ctx.last = 15;
      ch.ctx.count = (15 - (lane::kTentativeOffset & 15)) & 31;
    }
    const bool retime = ch.retime && tap.state == lane::kTrack;
    ch.fresh = false;
    if (tap.state == lane::kTrack) {
      ch.retime = false;
    }
    sample(ch, in, retime, symbols, events);
  }

 private:
  struct Context {
    uint32_t phase = 0;
    int32_t freq = 0;
    int m = 0;
    int count = 0;
    int last = 15;
    int64_t pi = 0;
    int64_t pq = 0;
    int64_t early = 0;
    int64_t late = 0;
    int64_t boundary = 0;
    bool boundary_valid = false;
    bool decision_valid = false;
    bool decision = false;
    bool partial = false;
    bool amp_valid = false;
    int64_t amp = 0;
    bool moments_valid = false;
    int moment_count = 0;
    int64_t mu = 0;
    int64_t m2 = 0;
    int64_t held_abs = 0;
    bool held_lead = false;
    lane::TransitionLosses losses;
    int64_t timing_acc = 0;
    int lock_count = 0;
    int64_t lock_sum = 0;
    int64_t mag_sum = 0;
    int fail_count = 0;
    bool locked = false;
    bool lol_sent = false;
    int gain = 48;
    // Combined channels
    bool amp_combined = false;
    bool rotated = false;
    int64_t p1i = 0;
    int64_t p1q = 0;
    int64_t early0q = 0;
    int64_t late0q = 0;
    int64_t boundary0q = 0;
    int64_t early1i = 0;
    int64_t early1q = 0;
    int64_t late1i = 0;
    int64_t late1q = 0;
    int64_t boundary1i = 0;
    int64_t boundary1q = 0;
    bool absent = false;
    int gain1 = 48;
  };

  // Combiner state of a channel
  struct Estimates {
    int64_t h[2][2] = {};
    int64_t var[2] = {};
    int count[2] = {};
    int ge[2] = {};
    int ref = 0;
    bool stale1 = false;
    bool pending = false;
    int delta = 0;
    int64_t snr_average[2] = {};
    int share_count = 0;
  };

  // Combiner word that the tracker reads at the next symbol
  struct Published {
    int64_t w[2][2] = {};
    int gain[2] = {48, 48};  // gain of each lane's estimates when the weights were formed
    int offset = 63;
    int64_t amplitude = 1;
    bool combining = false;
    bool rotate = false;
    int delta = 0;
    int share = 0;
  };

  struct Channel {
    bool armed = false;
    bool fresh = false;
    bool retime = false;
    Context ctx;
    Estimates est;
    Published pub;
  };

  // Cosine and sine of an angle in 1/1,024 cycle, from the quarter-wave table
  void phasor(uint32_t index, int& c, int& s) const {
    const int quadrant = int(index >> 8) & 3;
    const int j = int(index & 255);
    const int c0 = cosine_[j];
    const int s0 = cosine_[256 - j];
    switch (quadrant) {
      case 0: c = c0; s = s0; break;
      case 1: c = -s0; s = c0; break;
      case 2: c = -c0; s = -s0; break;
      default: c = s0; s = -c0; break;
    }
  }

  void rotate_by(uint32_t index, int64_t xi, int64_t xq, int64_t& ri, int64_t& rq) const {
    int c = 0;
    int s = 0;
    phasor(index, c, s);
    ri = floor_shift(xi * c + xq * s, 15);
    rq = floor_shift(xq * c - xi * s, 15);
  }

  // Derotate a tap sample, rounded to nearest
  void rotate_sample(uint32_t index, int64_t xi, int64_t xq, int64_t& ri, int64_t& rq) const {
    int c = 0;
    int s = 0;
    phasor(index, c, s);
    ri = lane::round_shift(xi * c + xq * s, 15);
    rq = lane::round_shift(xq * c - xi * s, 15);
  }

  static int64_t magnitude(int64_t a, int64_t b) {
    const int64_t x = std::llabs(a);
    const int64_t y = std::llabs(b);
    return std::max(x, y) + (std::min(x, y) >> 1);
  }

  static int64_t average(int64_t old_value, int64_t new_value, int shift) {
    if (shift == 0) {
      return new_value;
    }
    return old_value + floor_shift(new_value - old_value + (int64_t(1) << (shift - 1)), shift);
  }

  int angle(const int64_t h[2]) const {
    if (magnitude(h[0], h[1]) < (int64_t(kEstimateMin) << kEstimateFraction)) {
      return 0;
    }
    const int64_t x = std::llabs(h[0]);
    const int64_t y = std::llabs(h[1]);
    const int64_t high = std::max(x, y);
    const int64_t low = std::min(x, y);
    const Recip r = reciprocal(uint64_t(high));
    const int64_t t = std::min<int64_t>((low * r.mantissa) >> (r.exponent + 7), 256);
    const int octant = arctan_[t];
    const int first = y > x ? 256 - octant : octant;
    int result = 0;
    if (h[0] >= 0 && h[1] >= 0) {
      result = first;
    } else if (h[0] < 0 && h[1] >= 0) {
      result = 512 - first;
    } else if (h[0] < 0) {
      result = 512 + first;
    } else {
      result = 1024 - first;
    }
    return result & 1023;
  }

  // One symbol of the combiner: update the estimates and publish the next weights
  void combine(Channel& ch, const int64_t p[2][2], bool negative, int gain0, int gain1,
               bool first, bool absent, int span, bool frame) {
    Estimates& e = ch.est;
    const int gains[2] = {gain0, gain1};
    const int span_shift = span + kSpanBase;
    if (first) {
      e = Estimates();
      e.ge[0] = gain0;
      e.ge[1] = gain1;
    }

    // Lane 1 presence
    if (absent) {
      e.stale1 = true;
      ++stats_.absent_symbols;
    } else if (e.stale1) {
      e.stale1 = false;
      e.count[1] = 0;
      e.ge[1] = gain1;
      ++stats_.restarts;
    }

    // Follow each lane's gain
    for (int i = 0; i < 2; ++i) {
      if (gains[i] != e.ge[i]) {
        const int delta = std::max(-lane::kGainStepMax, std::min(lane::kGainStepMax, gains[i] - e.ge[i]));
        const int64_t ratio = lane::gain_ratio_entry(delta);
        const int64_t power = power_ratio_entry(delta);
        for (int k = 0; k < 2; ++k) {
          e.h[i][k] = saturate(floor_shift(e.h[i][k] * ratio, lane::kGainFraction), kEstimateW);
        }
        const unsigned __int128 scaled = (unsigned __int128)(uint64_t)e.var[i] * (uint64_t)power;
        e.var[i] = int64_t(std::min<unsigned __int128>(scaled >> lane::kGainFraction,
                                                       (unsigned __int128)((int64_t(1) << kVarianceW) - 1)));
        e.ge[i] += delta;
      }
    }

    // Update the estimates with the combined decision
    for (int i = 0; i < 2; ++i) {
      if (i == 1 && e.stale1) {
        continue;
      }
      int64_t x[2];
      for (int k = 0; k < 2; ++k) {
        x[k] = (negative ? -p[i][k] : p[i][k]) * (int64_t(1) << kEstimateFraction);
      }
      if (e.count[i] == 0) {
        e.h[i][0] = x[0];
        e.h[i][1] = x[1];
        e.var[i] = 0;
      } else {
        const int64_t er = floor_shift(x[0] - e.h[i][0], kEstimateFraction);
        const int64_t ei = floor_shift(x[1] - e.h[i][1], kEstimateFraction);
        const int64_t square = std::min<int64_t>(er * er + ei * ei, (int64_t(1) << kErrorSquareW) - 1);
        const int variance_shift = std::min(leading_one(uint64_t(e.count[i])), span_shift);
        e.var[i] = average(e.var[i], square << kVarianceFraction, variance_shift);
        const int estimate_shift = std::min(leading_one(uint64_t(e.count[i]) + 1), span_shift);
        int64_t h[2] = {average(e.h[i][0], x[0], estimate_shift), average(e.h[i][1], x[1], estimate_shift)};
        // In FRAME a full-span step keeps only a quarter of its part along the estimate, so the
        // magnitude averages over four times the span while the phase follows at the span
        if (frame && estimate_shift == span_shift &&
            magnitude(e.h[i][0], e.h[i][1]) >= (int64_t(kEstimateMin) << kEstimateFraction)) {
          int c = 0;
          int s = 0;
          phasor(uint32_t(angle(e.h[i])), c, s);
          const int64_t along = floor_shift((h[0] - e.h[i][0]) * c + (h[1] - e.h[i][1]) * s, 15);
          h[0] -= floor_shift(3 * along * c, 17);
          h[1] -= floor_shift(3 * along * s, 17);
          ++stats_.magnitude_steps;
        }
        e.h[i][0] = h[0];
        e.h[i][1] = h[1];
      }
      e.count[i] = std::min(e.count[i] + 1, kCountMax);
    }

    // Finish a reference change that the loop takes at this symbol
    if (e.pending) {
      for (int i = 0; i < 2; ++i) {
        int64_t ri = 0;
        int64_t rq = 0;
        rotate_by(uint32_t(e.delta), e.h[i][0], e.h[i][1], ri, rq);
        e.h[i][0] = saturate(ri, kEstimateW);
        e.h[i][1] = saturate(rq, kEstimateW);
      }
      e.ref = 1 - e.ref;
      e.pending = false;
    }

    // Weigh each lane
    bool weighted[2];
    int64_t mag[2];
    int64_t snr[2];
    Recip variance_recip[2];
    for (int i = 0; i < 2; ++i) {
      mag[i] = magnitude(e.h[i][0], e.h[i][1]);
      const int64_t hr = floor_shift(e.h[i][0], kEstimateFraction);
      const int64_t hi = floor_shift(e.h[i][1], kEstimateFraction);
      const int64_t square = hr * hr + hi * hi;
      const int64_t variance = std::max(e.var[i] >> kVarianceFraction, square >> kSnrMaxLog2);
      variance_recip[i] = reciprocal(uint64_t(variance));
      const bool present = e.count[i] >= kEstimateHold && !(i == 1 && e.stale1);
      const bool large = mag[i] >= (int64_t(kEstimateMin) << kEstimateFraction) &&
                         e.var[i] >= (int64_t(kVarianceMin) << kVarianceFraction);
      weighted[i] = present && large;
      if (present && !large) {
        ++stats_.below_minimum;
      }
      snr[i] = weighted[i]
                   ? (square * variance_recip[i].mantissa) >> (variance_recip[i].exponent + 15 - kShareFraction)
                   : 0;
    }

    // Change the reference at the next symbol when the other lane is better by 3 dB
    const int other = 1 - e.ref;
    if (weighted[other] && (!weighted[e.ref] || snr[other] > 2 * snr[e.ref])) {
      e.pending = true;
      e.delta = (angle(e.h[other]) - angle(e.h[e.ref])) & 1023;
      ++stats_.switches;
    }

    // Unit phasor of the reference
    int64_t u[2] = {int64_t(1) << 15, 0};
    if (mag[e.ref] >= (int64_t(kEstimateMin) << kEstimateFraction)) {
      const Recip r = reciprocal(uint64_t(mag[e.ref]));
      u[0] = floor_shift(e.h[e.ref][0] * r.mantissa, r.exponent);
      u[1] = floor_shift(e.h[e.ref][1] * r.mantissa, r.exponent);
    }

    // Weights for the next symbol
    Published& out = ch.pub;
    int offsets[2] = {63, 63};
    const Recip sum_recip = reciprocal(uint64_t(snr[0] + snr[1]));
    for (int i = 0; i < 2; ++i) {
      out.w[i][0] = 0;
      out.w[i][1] = 0;
      if (!weighted[i]) {
        continue;
      }
      const int shift = std::max(0, leading_one(uint64_t(mag[i])) - 15);
      const int64_t nr = floor_shift(e.h[i][0], shift);
      const int64_t ni = floor_shift(e.h[i][1], shift);
      const int64_t cr = floor_shift(nr * u[0] + ni * u[1], 15);
      const int64_t ci = floor_shift(nr * u[1] - ni * u[0], 15);
      // Divide by S0 + S1, so the combined symbol keeps one amplitude whatever the estimates do
      const int64_t wr = floor_shift(cr * variance_recip[i].mantissa, 16);
      const int64_t wi = floor_shift(ci * variance_recip[i].mantissa, 16);
      out.w[i][0] = floor_shift(wr * sum_recip.mantissa, 15);
      out.w[i][1] = floor_shift(wi * sum_recip.mantissa, 15);
      offsets[i] = std::max(0, std::min(63, variance_recip[i].exponent + sum_recip.exponent - shift -
                                                kWeightOffset));
    }

    // Bring both weights to the larger one's offset
    out.offset = std::min(offsets[0], offsets[1]);
    for (int i = 0; i < 2; ++i) {
      if (weighted[i]) {
        out.w[i][0] = floor_shift(out.w[i][0], offsets[i] - out.offset);
        out.w[i][1] = floor_shift(out.w[i][1], offsets[i] - out.offset);
      }
    }
    out.gain[0] = e.ge[0];
    out.gain[1] = e.ge[1];
    out.amplitude = int64_t(1) << kUnitLog2;
    out.combining = weighted[0] || weighted[1];
    out.rotate = e.pending;
    out.delta = e.delta;
    if (weighted[0] && weighted[1]) {
      ++stats_.both_weighted;
    }

    // B share from each lane's S averaged since lane 1 took weight, over up to 1,024 symbols
    if (!weighted[1]) {
      e.share_count = 0;
      out.share = 0;
    } else {
      const int shift = std::min(leading_one(uint64_t(e.share_count) + 1), kShareShiftMax);
      for (int i = 0; i < 2; ++i) {
        e.snr_average[i] = average(e.snr_average[i], snr[i] << kShareAverageFraction, shift);
      }
      e.share_count = std::min(e.share_count + 1, kShareCountMax);
      const Recip r = reciprocal(uint64_t(e.snr_average[0] + e.snr_average[1]));
      const int64_t share = (e.snr_average[1] * r.mantissa * 256 + (int64_t(1) << (r.exponent + 14))) >>
                            (r.exponent + 15);
      out.share = weighted[0] ? int(std::min<int64_t>(share, 255)) : 255;
    }
  }

  // Combined value at the prompt's scale
  static int64_t scaled(int64_t sum, int offset) {
    return std::max<int64_t>(-kPromptMax, std::min<int64_t>(kPromptMax, floor_shift(sum * 16, offset)));
  }

  void sample(Channel& ch, const Tap2& in, bool retime, std::vector<Symbol2>& symbols,
              std::vector<lane::Event>& events) {
    const lane::Tap& tap = in.tap;
    Context& c = ch.ctx;
    const bool combined = in.antenna == kAntennaCombined;
    const bool tracking = tap.state == lane::kTrack || tap.state == lane::kFrame;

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
      c.p1i = 0;
      c.p1q = 0;
    }

    int64_t ri = 0;
    int64_t rq = 0;
    rotate_sample(c.phase >> 22, tap.xi, tap.xq, ri, rq);
    int64_t r1i = 0;
    int64_t r1q = 0;
    if (combined && in.lane1_valid) {
      rotate_sample(c.phase >> 22, in.x1i, in.x1q, r1i, r1q);
    }

    // Prompt, early and late sums of both lanes
    const int64_t pi = c.pi + ri;
    const int64_t pq = c.pq + rq;
    const int64_t p1i = c.p1i + r1i;
    const int64_t p1q = c.p1q + r1q;
    const bool dump = c.count == c.last;
    if (c.count == c.last - 1) {
      c.early = ri;
      c.early0q = rq;
      c.early1i = r1i;
      c.early1q = r1q;
    } else if (dump) {
      c.early += ri;
      c.early0q += rq;
      c.early1i += r1i;
      c.early1q += r1q;
    }
    if (c.count == 0) {
      c.late = ri;
      c.late0q = rq;
      c.late1i = r1i;
      c.late1q = r1q;
    } else if (c.count == 1) {
      c.late += ri;
      c.late0q += rq;
      c.late1i += r1i;
      c.late1q += r1q;
    }
    const bool boundary_done = c.count == 2;
    if (combined && !in.lane1_valid) {
      c.absent = true;
    }

    uint32_t phase_next = c.phase + uint32_t(c.freq);
    int32_t freq_next = c.freq;
    int next_last = c.last;

    if (dump && !c.partial) {
      // Combine the lanes with the weights of the last symbol
      const bool use = combined && c.amp_valid;
      const bool weigh_lanes = use && ch.pub.combining;
      const bool absent = combined && c.absent;
      // Sums of w P and Re(w B) over the lanes, normalised with the weights' offset
      int64_t sum_i = pi;
      int64_t sum_q = pq;
      int64_t sum_b = c.boundary;
      int offset = 4;
      if (weigh_lanes) {
        // Bring each weight to the gain that its lane's prompt is in
        int64_t w[2][2];
        const int prompt_gain[2] = {c.gain, c.gain1};
        bool scaled_any = false;
        bool limited_any = false;
        for (int i = 0; i < 2; ++i) {
          const int change = prompt_gain[i] - ch.pub.gain[i];
          const int delta = std::max(-lane::kGainStepMax, std::min(lane::kGainStepMax, change));
          const int64_t ratio = lane::gain_ratio_entry(-delta);
          for (int k = 0; k < 2; ++k) {
            w[i][k] = floor_shift(ch.pub.w[i][k] * ratio, lane::kGainFraction);
          }
          const bool weighted = ch.pub.w[i][0] != 0 || ch.pub.w[i][1] != 0;
          scaled_any = scaled_any || (weighted && delta != 0);
          limited_any = limited_any || (weighted && delta != change);
        }
        stats_.weights_scaled += scaled_any;
        stats_.weights_limited += limited_any;
        const int lanes = absent ? 1 : 2;
        const int64_t p[2][2] = {{pi, pq}, {p1i, p1q}};
        const int64_t b[2][2] = {{c.boundary, c.boundary0q}, {c.boundary1i, c.boundary1q}};
        sum_i = 0;
        sum_q = 0;
        sum_b = 0;
        for (int i = 0; i < lanes; ++i) {
          sum_i += w[i][0] * p[i][0] - w[i][1] * p[i][1];
          sum_q += w[i][0] * p[i][1] + w[i][1] * p[i][0];
          sum_b += w[i][0] * b[i][0] - w[i][1] * b[i][1];
        }
        offset = ch.pub.offset;
      }
      const int64_t zi = weigh_lanes ? scaled(sum_i, offset) : pi;
      const int64_t zq = weigh_lanes ? scaled(sum_q, offset) : pq;
      if (weigh_lanes) {
        const int64_t raw[2] = {floor_shift(sum_i * 16, offset), floor_shift(sum_q * 16, offset)};
        for (int k = 0; k < 2; ++k) {
          stats_.prompt_high[k] += raw[k] > kPromptMax;
          stats_.prompt_low[k] += raw[k] < -kPromptMax;
        }
      }

      // A change between lane 0 alone and the weighted sum changes the scale: the amplitude
      // restarts from the combiner's S, or from the symbol on the way back
      bool amp_valid = c.amp_valid;
      if (combined && weigh_lanes && !c.amp_combined) {
        c.amp = ch.pub.amplitude;
      } else if (combined && !weigh_lanes && c.amp_combined) {
        amp_valid = false;
      }
      if (combined) {
        c.amp_combined = weigh_lanes;
      }

      const bool negative = sum_i < 0;
      const int64_t abs_i = std::llabs(zi);
      const int64_t abs_q = std::llabs(zq);
      const int64_t magnitude_z = std::max(abs_i, abs_q) + (std::min(abs_i, abs_q) >> 1);
      const int64_t amp_use = amp_valid ? c.amp : magnitude_z;
      const Recip r = reciprocal(uint64_t(amp_use));
      const int shift = r.exponent + 15 - lane::kNormBits + offset - 4;
      const int64_t re_n = saturate(floor_shift(sum_i * r.mantissa, shift), lane::kNormW);
      const int64_t im_n = saturate(floor_shift(sum_q * r.mantissa, shift), lane::kNormW);
      const int64_t z_n = saturate(floor_shift(sum_b * r.mantissa, shift), lane::kNormW);

      uint32_t esn0 = 0;
      if (c.moments_valid) {
        const int64_t root = c.mu >> (lane::kMuFraction - lane::kRootFraction);
        const int64_t square = root * root;
        const int64_t variance = (c.m2 << (2 * lane::kRootFraction - lane::kM2Fraction)) - square;
        if (variance <= 0) {
          esn0 = 0xffff;
        } else {
          const Recip r2 = reciprocal(uint64_t(variance));
          const int64_t value = ((square + (square >> 5) + (square >> 6)) * r2.mantissa) >> (r2.exponent + 8);
          esn0 = uint32_t(std::min<int64_t>(value, 0xffff));
        }
      }

      const int64_t carrier_error = negative ? -im_n : im_n;
      const int64_t phase_step = (carrier_error << 24) >> lane::frame_loop_kp(tap);
      const int64_t freq_step = (carrier_error << 20) >> lane::frame_loop_ki(tap);
      phase_next += uint32_t(phase_step);
      freq_next = int32_t(saturate(int64_t(c.freq) + freq_step, 32));

      next_last = 15;
      if (tracking) {
        if (c.decision_valid && c.boundary_valid && negative != c.decision) {
          const int64_t timing_error = c.decision ? -z_n : z_n;
          const int64_t threshold = int64_t(1) << (tap.timing_gain + lane::kTimingShift);
          const int64_t acc = lane::slip_accumulate(c.timing_acc, timing_error, tap.timing_gain);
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

      c.amp = amp_valid ? c.amp + floor_shift(abs_i - c.amp, lane::kAmplitudeShift) : magnitude_z;
      c.amp_valid = true;
      const int64_t abs_re = std::llabs(re_n);
      const int64_t abs_im = std::llabs(im_n);
      // The previous symbol with its sides' losses added back. The losses restart as the moments
      // start and are learned only from the symbols that enter them.
      const bool moments_start = !c.moments_valid && c.moment_count >= lane::kMomentHoldoff;
      if (moments_start) {
        c.losses = lane::TransitionLosses();
      }
      const int64_t value = lane::learn_losses(c.losses, c.held_abs, c.held_lead, trail,
                                               moments_start || c.moments_valid);
      c.held_abs = abs_re;
      c.held_lead = trail;
      if (c.moments_valid) {
        c.mu = lane::moment_step(c.mu, value << (lane::kMuFraction - 1), c.moment_count);
        c.m2 = lane::moment_step(c.m2, (value * value) << (lane::kM2Fraction - 2), c.moment_count);
        c.moment_count = std::min(c.moment_count + 1, lane::kMomentCountMax);
      } else if (c.moment_count < lane::kMomentHoldoff) {
        c.moment_count += 1;
      } else {
        c.mu = value << (lane::kMuFraction - 1);
        c.m2 = (value * value) << (lane::kM2Fraction - 2);
        c.moments_valid = true;
        c.moment_count = 1;
      }

      c.lock_sum += abs_re - abs_im;
      c.mag_sum += abs_re + abs_im;
      c.lock_count += 1;
      if (c.lock_count == lane::kLockWindow) {
        const bool good = 4 * c.lock_sum > c.mag_sum;
        c.locked = good;
        if (tracking) {
          c.fail_count = good ? 0 : std::min(c.fail_count + 1, 15);
          if (!good && tap.lock_windows != 0 && c.fail_count >= tap.lock_windows && !c.lol_sent) {
            lane::Event event;
            event.code = lane::kLossOfLock;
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

      // Turn the loop with a reference change
      if (use && ch.pub.rotate) {
        phase_next += uint32_t(ch.pub.delta) << 22;
        c.rotated = true;
      }

      if (tracking) {
        Symbol2 out;
        lane::Symbol& symbol = out.symbol;
        symbol.channel = tap.channel;
        symbol.epoch = tap.epoch;
        symbol.soft = int(std::min<int64_t>(7, std::max<int64_t>(-8, floor_shift(re_n, 6))));
        symbol.frame = tap.frame;
        symbol.stamp = tap.stamp;
        const int rate = std::min(tap.rate, 5);
        symbol.loop_word = tap.nco_word + uint32_t(int32_t(freq_next) >> (7 - rate));
        symbol.esn0 = esn0;
        symbol.locked = c.locked;
        if (in.antenna == kAntennaB) {
          out.b_share = 255;
        } else if (combined && use && !absent) {
          out.b_share = ch.pub.share;
        }
        symbols.push_back(out);
      }

      if (combined) {
        const int64_t p[2][2] = {{pi, pq}, {p1i, p1q}};
        combine(ch, p, negative, c.gain, c.gain1, !use, absent, in.span, tap.state == lane::kFrame);
        c.absent = false;
      }
    }

    if (boundary_done) {
      c.boundary = c.early + c.late;
      c.boundary0q = c.early0q + c.late0q;
      c.boundary1i = c.early1i + c.late1i;
      c.boundary1q = c.early1q + c.late1q;
      c.boundary_valid = !(combined && c.rotated);
      c.rotated = false;
    }
    if (dump) {
      c.pi = 0;
      c.pq = 0;
      c.p1i = 0;
      c.p1q = 0;
      c.partial = false;
      c.count = 0;
      c.last = next_last;
    } else {
      c.pi = pi;
      c.pq = pq;
      c.p1i = p1i;
      c.p1q = p1q;
      c.count += 1;
      if (tap.gain != c.gain) {
        const int delta = std::max(-lane::kGainStepMax, std::min(lane::kGainStepMax, tap.gain - c.gain));
        const int64_t ratio = lane::gain_ratio_entry(delta);
        c.pi = saturate(floor_shift(c.pi * ratio, lane::kGainFraction), lane::kPromptW - 1);
        c.pq = saturate(floor_shift(c.pq * ratio, lane::kGainFraction), lane::kPromptW - 1);
        if (!(combined && c.amp_combined)) {
          c.amp = std::min(floor_shift(c.amp * ratio, lane::kGainFraction), (int64_t(1) << lane::kAmpW) - 1);
        }
        c.gain += delta;
      }
      if (combined && in.gain1 != c.gain1) {
        const int delta = std::max(-lane::kGainStepMax, std::min(lane::kGainStepMax, in.gain1 - c.gain1));
        const int64_t ratio = lane::gain_ratio_entry(delta);
        c.p1i = saturate(floor_shift(c.p1i * ratio, lane::kGainFraction), lane::kPromptW - 1);
        c.p1q = saturate(floor_shift(c.p1q * ratio, lane::kGainFraction), lane::kPromptW - 1);
        c.gain1 += delta;
      }
    }
    c.phase = phase_next;
    c.freq = freq_next;
    c.m = (c.m + 1) & 15;
  }

  CombineStats stats_;
  std::array<int, 257> cosine_{};
  std::array<int, 257> arctan_{};
  std::array<Channel, lane::kChannels> channels_{};
};

}  // namespace trk
