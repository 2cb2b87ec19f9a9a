// Generator and model self test

#include <cmath>
#include <complex>
#include <cstdio>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "wr_air.h"
#include "wr_bfm.h"
#include "wr_burst.h"
#include "wr_model.h"
#include "wr_node_model.h"
#include "wr_rng.h"

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string& what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

using Complex = std::complex<double>;
constexpr double kPi = 3.14159265358979323846;

// Generate a whole burst and keep the samples that cover it
std::vector<Complex> capture(wr::BurstGenerator& generator, double until) {
  std::vector<Complex> samples;
  while (generator.time() < until) {
    const wr::Sample sample = generator.next();
    samples.emplace_back(sample.i, sample.q);
  }
  return samples;
}

// Integrate and dump with known timing and carrier, one complex value per symbol
std::vector<Complex> matched_symbols(const std::vector<Complex>& samples, const wr::BurstSpec& burst,
                                     int symbols) {
  std::vector<Complex> result;
  const double centre = wr::channel_centre(burst.channel);
  for (int s = 0; s < symbols; ++s) {
    const double begin = wr::BurstGenerator::boundary_time(burst, s);
    const double end = wr::BurstGenerator::boundary_time(burst, s + 1);
    auto first = static_cast<size_t>(std::ceil(begin * wr::kSampleRate));
    auto last = static_cast<size_t>(std::ceil(end * wr::kSampleRate));
    Complex sum = 0.0;
    for (size_t n = first; n < last && n < samples.size(); ++n) {
      const double t = static_cast<double>(n) / wr::kSampleRate;
      const double elapsed = t - burst.start;
      const double angle =
          2.0 * kPi * ((centre + burst.carrier_hz) * elapsed + 0.5 * burst.carrier_drift * elapsed * elapsed) +
          burst.phase;
      sum += samples[n] * std::polar(1.0, -angle);
    }
    result.push_back(sum / static_cast<double>(last - first));
  }
  return result;
}

wr::Frame random_frame(wr::Rng& rng, int length) {
  wr::Frame frame;
  frame.node = static_cast<uint8_t>(rng.range(0, 255));
  for (int i = 0; i < length; ++i) frame.payload.push_back(static_cast<uint8_t>(rng.range(0, 255)));
  return frame;
}

void test_crc() {
  std::printf("crc32\n");
  const char* text = "123456789";
  check(wr::crc32(reinterpret_cast<const uint8_t*>(text), std::strlen(text)) == 0xCBF43926u,
        "CRC-32 check value of 123456789");
  check(wr::crc32(nullptr, 0) == 0x00000000u, "CRC-32 of no bytes");
  const std::vector<uint8_t> zeros(4, 0);
  check(wr::crc32(zeros) == 0x2144DF1Cu, "CRC-32 of four zero bytes");

  // Appending the CRC little end first gives the IEEE residue
  wr::Frame frame;
  frame.node = 0x5A;
  frame.payload = {1, 2, 3, 4, 5, 6, 7, 8};
  std::vector<uint8_t> bytes = frame.crc_bytes();
  const uint32_t crc = wr::crc32(bytes);
  for (int i = 0; i < 4; ++i) bytes.push_back(static_cast<uint8_t>(crc >> (8 * i)));
  check((~wr::crc32(bytes)) == 0xDEBB20E3u, "CRC-32 residue");
}

void test_encoder() {
  std::printf("encoder\n");
  std::vector<uint8_t> impulse(7, 0);
  impulse[0] = 1;
  const std::vector<uint8_t> response = wr::conv_encode(impulse);
  const std::vector<uint8_t> expected = {1, 1, 1, 0, 1, 1, 1, 1, 0, 0, 0, 1, 1, 1};
  check(response == expected, "impulse response 11 10 11 11 00 01 11");

  // Info bit layout
  wr::Rng rng(3);
  for (int length : {8, 9, 64, 127, 128}) {
    const wr::Frame frame = random_frame(rng, length);
    const std::vector<uint8_t> bits = wr::info_bits(frame);
    check(bits.size() == static_cast<size_t>(16 + 8 * length + 32 + 6), "info bit count");
    check(wr::conv_encode(bits).size() == static_cast<size_t>(wr::coded_symbols(length)),
          "coded symbol count");
    uint32_t header = 0;
    for (int i = 0; i < 16; ++i) header = (header << 1) | bits[static_cast<size_t>(i)];
    check(header == ((static_cast<uint32_t>(frame.node) << 8) | static_cast<uint32_t>(length)),
          "header bits, node then length, MSB first");
    uint32_t crc = 0;
    for (int i = 0; i < 32; ++i) crc = (crc << 1) | bits[static_cast<size_t>(16 + 8 * length + i)];
    check(crc == frame.crc(), "CRC sent bit 31 first");
    bool tail_zero = true;
    for (size_t i = bits.size() - 6; i < bits.size(); ++i) tail_zero = tail_zero && bits[i] == 0;
    check(tail_zero, "six zero tail bits");
  }

  // Preamble layout
  const wr::Frame frame = random_frame(rng, 8);
  const std::vector<uint8_t> burst = wr::burst_bits(0xA5F00F5Au, frame);
  check(burst.size() == static_cast<size_t>(wr::burst_symbols(8)), "burst symbol count");
  bool carrier = true;
  for (int i = 0; i < 64; ++i) carrier = carrier && burst[static_cast<size_t>(i)] == 0;
  check(carrier, "64 carrier symbols of bit 0");
  bool alternating = true;
  for (int i = 0; i < 32; ++i) alternating = alternating && burst[static_cast<size_t>(64 + i)] == ((i & 1) == 0);
  check(alternating, "32 alternating symbols starting with bit 1");
  uint32_t sync = 0;
  for (int i = 0; i < 32; ++i) sync = (sync << 1) | burst[static_cast<size_t>(96 + i)];
  check(sync == 0xA5F00F5Au, "sync word MSB first");
}

void test_round_trip() {
  std::printf("encode and decode round trip\n");
  wr::Rng rng(7);
  int decoded = 0;
  int total = 0;
  for (int length = wr::kMinPayload; length <= wr::kMaxPayload; ++length) {
    const wr::Frame frame = random_frame(rng, length);
    const std::vector<uint8_t> coded = wr::conv_encode(wr::info_bits(frame));

    // Noise-free, then soft symbols at Eb/N0 = 4 dB quantised to 4 bits
    for (int noisy = 0; noisy < 2; ++noisy) {
      std::vector<int> soft;
      const double sigma = noisy ? std::sqrt(1.0 / (2.0 * 0.5 * std::pow(10.0, 0.4))) : 0.0;
      for (uint8_t bit : coded) {
        const double value = (bit ? -1.0 : 1.0) + sigma * rng.normal();
        soft.push_back(static_cast<int>(std::max(-8.0, std::min(7.0, std::nearbyint(4.0 * value)))));
      }
      wr::Frame parsed;
      const bool good = wr::parse_info_bits(wr::viterbi_decode(soft), parsed);
      ++total;
      if (good && parsed.node == frame.node && parsed.payload == frame.payload) ++decoded;
      if (!noisy) check(good && parsed.payload == frame.payload, "clean decode of length " + std::to_string(length));
    }
  }
  std::printf("  %d of %d frames decoded\n", decoded, total);
  check(decoded >= total - 3, "round trip at Eb/N0 = 4 dB");

  // A corrupted CRC must be caught
  const wr::Frame frame = random_frame(rng, 16);
  std::vector<uint8_t> bits = wr::info_bits(frame);
  bits[16 + 8 * 16 + 3] ^= 1u;
  wr::Frame parsed;
  check(!wr::parse_info_bits(bits, parsed), "CRC error detected");
}

void test_nco() {
  std::printf("NCO words\n");
  check(wr::nco_word(1500.0) == 100663296u, "1,500 Hz");
  check(wr::nco_word(-1500.0) == static_cast<uint32_t>(-100663296), "-1,500 Hz");
  check(std::fabs(wr::nco_hz(wr::nco_word(-733.25)) + 733.25) < 1.0e-4, "word round trip");
  check(wr::channel_centre(0) == 16000.0 && wr::channel_centre(15) == 496000.0, "upper channel centres");
  check(wr::channel_centre(16) == -496000.0 && wr::channel_centre(31) == -16000.0, "lower channel centres");
}

// Carrier preamble spectrum: the peak must sit at the channel centre plus offset
void test_spectrum() {
  std::printf("spectrum at the channel centres\n");
  struct Case {
    int channel;
    double offset;
  };
  const Case cases[] = {{0, 0.0}, {5, 1500.0}, {15, -1500.0}, {16, 977.0}, {31, 0.9765625}, {20, -444.0}};
  wr::Rng rng(11);
  for (const Case& item : cases) {
    wr::BurstGenerator generator(5, 0.0);
    wr::BurstSpec burst;
    burst.channel = item.channel;
    burst.rate = 5;
    burst.start = 0.0;
    burst.frame = random_frame(rng, 8);
    burst.amplitude = 1000.0;
    burst.carrier_hz = item.offset;
    burst.phase = 1.0;
    generator.add_burst(burst);
    const std::vector<Complex> samples = capture(generator, 0.064);

    // Power at a frequency over the 64 carrier symbols
    auto power = [&samples](double hz) {
      Complex sum = 0.0;
      const Complex step = std::polar(1.0, -2.0 * kPi * hz / wr::kSampleRate);
      Complex rotor = 1.0;
      for (const Complex& sample : samples) {
        sum += sample * rotor;
        rotor *= step;
        if ((&sample - samples.data()) % 4096 == 0) rotor /= std::abs(rotor);
      }
      return std::norm(sum / static_cast<double>(samples.size()));
    };

    // Search +/-2 kHz around the centre in 1 Hz steps, after a coarse 15.625 Hz pass
    const double centre = wr::channel_centre(item.channel);
    double best = centre;
    double best_power = -1.0;
    for (double hz = centre - 2000.0; hz <= centre + 2000.0; hz += 15.625) {
      const double p = power(hz);
      if (p > best_power) best_power = p, best = hz;
    }
    const double coarse = best;
    for (double hz = coarse - 16.0; hz <= coarse + 16.0; hz += 0.5) {
      const double p = power(hz);
      if (p > best_power) best_power = p, best = hz;
    }
    const double neighbour = power(wr::channel_centre((item.channel + 1) % wr::kChannels));
    std::printf("  channel %2d offset %9.3f Hz: peak at %+10.2f Hz from centre, %.1f dB above the next channel\n",
                item.channel, item.offset, best - centre, 10.0 * std::log10(best_power / neighbour));
    check(std::fabs(best - centre - item.offset) <= 1.0, "carrier peak position");
    check(std::fabs(std::sqrt(best_power) - 1000.0) < 5.0, "carrier amplitude");
    check(best_power / neighbour > 1.0e5, "energy in the next channel");
  }
}

// Es/N0, timing and decode through an ideal receiver with known parameters
void test_ideal_receiver() {
  std::printf("ideal receiver on generated bursts\n");
  struct Case {
    int channel;
    int rate;
    double esn0;
    double offset;
    double drift;
    double ppm;
    double ppm_drift;
    int length;
  };
  const Case cases[] = {
      {3, 5, 6.0, 1500.0, 0.0, 20.0, 0.0, 32},   {28, 5, 10.0, -1500.0, 20.0, -20.0, 5.0, 128},
      {0, 4, 8.0, 0.0, 0.0, 0.0, 0.0, 8},        {31, 5, 3.0, 250.0, -10.0, 10.0, -2.0, 64},
  };
  wr::Rng rng(13);
  for (const Case& item : cases) {
    wr::BurstGenerator generator(17 + static_cast<uint64_t>(item.channel), 40.0);
    wr::BurstSpec burst;
    burst.channel = item.channel;
    burst.rate = item.rate;
    burst.start = 0.003;
    burst.sync_word = 0x1ACFFC1Du;
    burst.frame = random_frame(rng, item.length);
    burst.esn0_db = item.esn0;
    burst.carrier_hz = item.offset;
    burst.carrier_drift = item.drift;
    burst.clock_ppm = item.ppm;
    burst.clock_drift = item.ppm_drift;
    burst.phase = rng.uniform(0.0, 2.0 * kPi);
    generator.add_burst(burst);

    // A second burst in the next channel must not disturb the first
    wr::BurstSpec other = burst;
    other.channel = (item.channel + 1) % wr::kChannels;
    other.esn0_db = item.esn0 + 20.0;
    other.frame = random_frame(rng, 8);
    generator.add_burst(other);

    const std::vector<Complex> samples = capture(generator, wr::BurstGenerator::end_time(burst) + 0.001);
    const int symbols = wr::burst_symbols(item.length);
    const std::vector<Complex> values = matched_symbols(samples, burst, symbols);
    const std::vector<uint8_t> bits = wr::burst_bits(burst.sync_word, burst.frame);

    // Es/N0 from the real part's mean and the imaginary part's spread
    double mean = 0.0;
    double spread = 0.0;
    for (int s = 0; s < symbols; ++s) {
      const Complex& value = values[static_cast<size_t>(s)];
      mean += (bits[static_cast<size_t>(s)] ? -1.0 : 1.0) * value.real();
      spread += value.imag() * value.imag();
    }
    mean /= symbols;
    spread /= symbols;
    const double measured = 10.0 * std::log10(mean * mean / (2.0 * spread));
    std::printf("  channel %2d rate %d: Es/N0 set %.1f dB, measured %.2f dB\n", item.channel, item.rate,
                item.esn0, measured);
    check(std::fabs(measured - item.esn0) < 0.5, "Es/N0 calibration");

    // Decode the coded block after the sync word
    std::vector<int> soft;
    for (int s = wr::kPreambleSymbols; s < symbols; ++s) {
      const double value = values[static_cast<size_t>(s)].real() / mean;
      soft.push_back(static_cast<int>(std::max(-8.0, std::min(7.0, std::nearbyint(4.0 * value)))));
    }
    wr::Frame parsed;
    const bool good = wr::parse_info_bits(wr::viterbi_decode(soft), parsed);
    check(good && parsed.payload == burst.frame.payload && parsed.node == burst.frame.node,
          "decode of generated burst");

    // Sync end lands where the drifting clock puts it
    const double expected = burst.start + 128.0 / (wr::symbol_rate(item.rate) * (1.0 + 1.0e-6 * item.ppm));
    check(std::fabs(wr::BurstGenerator::sync_end_time(burst) - expected) < 2.0e-6 * (1.0 + std::fabs(item.ppm_drift)),
          "sync end time");
  }
}

// The sidelobes of strong square-pulse bursts in other channels, against the density the model gives them
void test_other_signals() {
  std::printf("other bursts' sidelobes in a burst's band\n");
  constexpr double kNoise = 20.0;
  const double band_centre = wr::channel_centre(20) - 200.0;
  const int burst_rate = 5;

  // Eight bursts at 47 dB in channels 8 to 15, levels set against the noise and then sent without it,
  // caught in their coded blocks
  wr::Rng rng(19);
  wr::BurstGenerator generator(23, kNoise);
  double density = 0.0;
  for (int channel = 8; channel < 16; ++channel) {
    wr::BurstSpec other;
    other.channel = channel;
    other.rate = 5;
    other.start = -0.13;
    other.frame = random_frame(rng, 128);
    other.esn0_db = 47.0;
    other.carrier_hz = rng.uniform(-1400.0, 1400.0);
    other.clock_ppm = rng.uniform(-20.0, 20.0);
    other.phase = rng.uniform(0.0, 2.0 * kPi);
    generator.add_burst(other);
    density += wr::in_band_ratio(other.esn0_db, other.rate, true,
                                 wr::channel_centre(channel) + other.carrier_hz - band_centre, burst_rate);
  }
  generator.set_noise(0.0);
  constexpr size_t kLength = size_t(1) << 18;
  const std::vector<Complex> samples = capture(generator, static_cast<double>(kLength) / wr::kSampleRate);

  // Mean power of the DFT bins within half the symbol rate of the carrier, over the noise's 2 sigma^2
  const double spacing = wr::kSampleRate / static_cast<double>(kLength);
  const double half = 0.5 * wr::symbol_rate(burst_rate);
  double power = 0.0;
  int bins = 0;
  for (double hz = std::ceil((band_centre - half) / spacing) * spacing; hz <= band_centre + half; hz += spacing) {
    Complex sum = 0.0;
    const Complex step = std::polar(1.0, -2.0 * kPi * hz / wr::kSampleRate);
    Complex rotor = 1.0;
    for (size_t n = 0; n < samples.size(); ++n) {
      sum += samples[n] * rotor;
      rotor *= step;
      if (n % 4096 == 0) rotor /= std::abs(rotor);
    }
    power += std::norm(sum) / static_cast<double>(samples.size());
    ++bins;
  }
  const double measured = power / bins / (2.0 * kNoise * kNoise);
  std::printf("  channel 20's band: sidelobes at %.3f of the noise density over %d bins, model %.3f, %zu samples "
              "clipped\n",
              measured, bins, density, static_cast<size_t>(generator.clipped()));
  check(density > 0.25, "sidelobes of strong bursts reach the channel");
  check(std::fabs(measured - density) < 0.2 * density, "density of other bursts' sidelobes");
  check(generator.clipped() == 0, "no clipping");

  // A carrier counts only inside the band, where it spreads its power
  check(wr::in_band_ratio(52.0, 0, false, 32200.0, 5) == 0.0, "carrier outside the band");
  const double inside = wr::in_band_ratio(20.0, 0, false, 300.0, 5);
  check(std::fabs(inside / (100.0 * 1024.0 / 32768.0) - 1.0) < 1.0e-9, "carrier inside the band");
}

void test_dc_and_quantiser() {
  std::printf("DC offset and quantiser\n");
  wr::BurstGenerator generator(23, 10.0);
  generator.set_dc(300.0, -200.0);
  generator.add_dc_step({0.01, -500.0, 400.0});
  double sum_i = 0.0;
  double sum_q = 0.0;
  double after_i = 0.0;
  double after_q = 0.0;
  int before = 0;
  int after = 0;
  while (generator.time() < 0.02) {
    const double t = generator.time();
    const wr::Sample sample = generator.next();
    if (t < 0.01) {
      sum_i += sample.i, sum_q += sample.q, ++before;
    } else {
      after_i += sample.i, after_q += sample.q, ++after;
    }
  }
  check(std::fabs(sum_i / before - 300.0) < 1.0 && std::fabs(sum_q / before + 200.0) < 1.0, "DC offset");
  check(std::fabs(after_i / after + 500.0) < 1.0 && std::fabs(after_q / after - 400.0) < 1.0, "DC step");

  wr::BurstGenerator loud(29, 3000.0);
  int low = 0;
  int high = 0;
  for (int n = 0; n < 10000; ++n) {
    const wr::Sample sample = loud.next();
    low = std::min<int>(low, sample.i);
    high = std::max<int>(high, sample.i);
  }
  check(low == -2048 && high == 2047 && loud.clipped() > 0, "12-bit clipping");
}


// Stream source pacing and packing
void test_stream_source() {
  std::printf("stream source\n");
  wr::BurstGenerator generator(31, 20.0);
  wr::StreamSource source(generator, 5, 8);
  source.start(10);
  uint64_t previous = 0;
  uint64_t shortest = ~0ULL;
  uint64_t longest = 0;
  for (uint64_t cycle = 0; cycle < 800000; ++cycle) {
    uint8_t tvalid = 0;
    uint32_t tdata = 0;
    source.drive(cycle, false, tvalid, tdata);
    source.observe(cycle, tvalid, true);
    if (tvalid) {
      if (previous) {
        shortest = std::min(shortest, cycle - previous);
        longest = std::max(longest, cycle - previous);
      }
      previous = cycle;
    }
  }
  std::printf("  %llu samples in 800,000 cycles, spacing %llu to %llu cycles\n",
              static_cast<unsigned long long>(source.accepted()), static_cast<unsigned long long>(shortest),
              static_cast<unsigned long long>(longest));
  check(std::llabs(static_cast<long long>(source.accepted()) - 10240) <= 1, "1.024 MS/s on average");
  check(shortest >= 78 - 16 && longest <= 79 + 16, "jitter within +/-8 cycles");
  check(wr::StreamSource::pack({-1, 5}) == 0x0005FFFFu, "I in bits 15:0, Q in 31:16, sign-extended");
  check(wr::StreamSource::pack({-2048, -2048}) == 0xF800F800u, "most negative sample");
}

// APB requester against a target with two wait states
void test_apb() {
  std::printf("APB requester\n");
  wr::ApbDriver driver;
  wr::ApbResult result;
  bool done = false;
  driver.push({false, 0x2004, 0, 0, &result, &done});
  wr::ApbPins pins;
  int access_cycles = 0;
  bool setup_seen = false;
  for (uint64_t cycle = 0; cycle < 20 && !done; ++cycle) {
    driver.drive(pins);
    if (pins.psel && !pins.penable) setup_seen = true;
    const bool access = pins.psel && pins.penable;
    if (access) ++access_cycles;
    driver.observe(cycle, access && access_cycles == 3, 0xCAFEF00Du, false);
  }
  check(setup_seen && done, "setup then access");
  check(result.data == 0xCAFEF00Du && result.wait_states == 2 && !result.error, "read data and wait states");
}

// AXI memory: a well-formed burst, then protocol faults
void test_axi_memory() {
  std::printf("AXI write memory\n");
  wr::AxiMemory memory(9);
  memory.set_stall(0.5);
  std::vector<std::string> faults;
  std::vector<wr::AxiBurst> responses;
  memory.on_error = [&faults](const std::string& text) { faults.push_back(text); };
  memory.on_response = [&responses](const wr::AxiBurst& burst) { responses.push_back(burst); };

  // Send one burst, holding each valid until its ready
  auto send = [&memory](uint64_t address, int beats, uint8_t strobes, uint64_t limit) {
    wr::AxiOut out;
    out.awaddr = address;
    out.awlen = static_cast<uint8_t>(beats - 1);
    out.awsize = 3;
    out.awburst = 1;
    out.awvalid = 1;
    out.bready = 1;
    int sent = 0;
    for (uint64_t cycle = 0; cycle < limit; ++cycle) {
      out.wvalid = sent < beats;
      out.wdata = 0x1111111111111111ULL * static_cast<uint64_t>(sent + 1);
      out.wlast = sent == beats - 1;
      out.wstrb = strobes;
      wr::AxiIn in;
      memory.drive(in);
      const bool aw = out.awvalid && in.awready;
      const bool w = out.wvalid && in.wready;
      memory.observe(cycle, false, true, out);
      if (aw) out.awvalid = 0;
      if (w) ++sent;
    }
  };
  send(0x1000000100, 4, 0xFF, 200);
  check(faults.empty(), "clean burst raises no fault");
  check(responses.size() == 1 && responses[0].response == 0, "one OKAY response");
  check(memory.read(0x1000000100) == 0x1111111111111111ULL && memory.read(0x1000000118) == 0x4444444444444444ULL,
        "beats written in order");

  send(0x10000001E0, 8, 0xFF, 200);
  check(!faults.empty(), "burst across a 256-byte slot is flagged");
  faults.clear();
  send(0x1000000200, 1, 0x0F, 200);
  check(!faults.empty(), "partial strobes are flagged");

  faults.clear();
  memory.add_error({0x2000000000, 0x2000001000, 2, true});
  responses.clear();
  send(0x2000000000, 2, 0xFF, 200);
  check(responses.size() == 1 && responses[0].response == 2 && !memory.written(0x2000000000),
        "error range answers SLVERR and writes nothing");
}

// Scoreboard against hand-made records
void test_scoreboard() {
  std::printf("scoreboard\n");
  int errors = 0;
  std::string last;
  wr::Scoreboard board([&](const std::string& text) { ++errors, last = text; }, [](const std::string&) {});
  board.stamp_of = [](uint64_t sample) { return static_cast<double>(sample) * 1.0e9 / wr::kSampleRate; };

  wr::Rng rng(41);
  wr::BurstSpec burst;
  burst.channel = 4;
  burst.rate = 5;
  burst.start = 0.05;
  burst.frame = random_frame(rng, 12);
  burst.esn0_db = 12.0;
  burst.carrier_hz = 700.0;
  board.add_burst(burst, true);
  board.commit(4, 0.0, 1, false, true);
  board.settle(0.12, 0.03);

  const double sync_end = wr::BurstGenerator::sync_end_time(burst);
  const auto sample = static_cast<uint64_t>(std::ceil(sync_end * wr::kSampleRate)) - 1;
  auto good = [&]() {
    wr::Record record;
    record.ring = 0;
    record.words[0] = 1u | (static_cast<uint64_t>(WR_RS_DECODED) << 4) | (4ULL << 8) | (1ULL << 16) |
                      (0ULL << 32) | (static_cast<uint64_t>(burst.frame.node) << 48) | (12ULL << 56);
    record.words[1] = static_cast<uint64_t>(static_cast<double>(sample) * 1.0e9 / wr::kSampleRate + 20000.0);
    record.words[2] = wr::nco_word(704.0) | (static_cast<uint64_t>(256.0 * std::pow(10.0, 1.3)) << 32) |
                      WR_REC_FLAG_HAS_PAYLOAD;
    record.payload = burst.frame.payload;
    return record;
  };

  board.observe(good(), 1.0);
  board.finish(1.0, true);
  check(errors == 0, "matching record passes" + (errors ? ": " + last : std::string()));

  // Each single fault must be caught by a fresh board
  struct Fault {
    const char* name;
    std::function<void(wr::Record&)> change;
  };
  const Fault faults[] = {
      {"payload byte", [](wr::Record& r) { r.payload[3] ^= 0x10; }},
      {"epoch", [](wr::Record& r) { r.words[0] ^= 3ULL << 16; }},
      {"sequence number", [](wr::Record& r) { r.words[0] |= 1ULL << 32; }},
      {"node", [](wr::Record& r) { r.words[0] ^= 1ULL << 48; }},
      {"stamp a quarter symbol late", [](wr::Record& r) { r.words[1] += 250000; }},
      {"frequency 20 Hz off", [](wr::Record& r) { r.words[2] = (r.words[2] & ~0xFFFFFFFFULL) | wr::nco_word(724.0); }},
      {"Es/N0 2 dB high", [](wr::Record& r) { r.words[2] = (r.words[2] & ~(0xFFFFULL << 32)) | (static_cast<uint64_t>(256.0 * std::pow(10.0, 1.4)) << 32); }},
      {"status CRC_ERROR", [](wr::Record& r) { r.words[0] |= static_cast<uint64_t>(WR_RS_CRC_ERROR) << 4; }},
      {"reserved bit", [](wr::Record& r) { r.words[0] |= 1ULL << 15; }},
      {"B share in an A record", [](wr::Record& r) { r.words[2] |= 1ULL << 50; }},
      {"ANTENNA combined in an A record", [](wr::Record& r) { r.words[0] |= 2ULL << 13; }},
  };
  for (const Fault& fault : faults) {
    int count = 0;
    wr::Scoreboard faulty([&count](const std::string&) { ++count; }, [](const std::string&) {});
    faulty.stamp_of = board.stamp_of;
    faulty.add_burst(burst, true);
    faulty.commit(4, 0.0, 1, false, true);
    faulty.settle(0.12, 0.03);
    wr::Record record = good();
    fault.change(record);
    faulty.observe(record, 1.0);
    check(count > 0, std::string("fault caught: ") + fault.name);
  }

  // A missing record, and a record for no burst on a quiet channel
  {
    int count = 0;
    wr::Scoreboard missing([&count](const std::string&) { ++count; }, [](const std::string&) {});
    missing.add_burst(burst, true);
    missing.settle(0.12, 0.03);
    missing.finish(1.0, true);
    check(count == 1, "missing record caught");
  }
  {
    int count = 0;
    wr::Scoreboard extra([&count](const std::string&) { ++count; }, [](const std::string&) {});
    wr::Record record;
    record.words[0] = 1u | (static_cast<uint64_t>(WR_RS_NO_TIMING) << 4) | (4ULL << 8);
    extra.observe(record, 1.0);
    check(count == 1, "unexpected header-only record caught");
  }

  // The rest of a burst aborted in progress: one record of it passes after an abort
  // before the sync word, and nothing after a later abort
  struct RestCase {
    const char* name;
    double abort_time;
    int records;
    uint16_t epoch;
    bool caught;
  };
  const RestCase rests[] = {
      {"rest decoded under the abort's epoch passes", 0.078, 1, 2, false},
      {"no record of the rest passes", 0.078, 0, 2, false},
      {"rest decoded under the old epoch caught", 0.078, 1, 1, true},
      {"second record of the rest caught", 0.078, 2, 2, true},
      {"rest decoded after an abort past the sync word caught", sync_end + 0.01, 1, 2, true},
  };
  for (const RestCase& item : rests) {
    int count = 0;
    std::string text;
    wr::Scoreboard rest([&](const std::string& what) { ++count, text = what; }, [](const std::string&) {});
    rest.stamp_of = board.stamp_of;
    rest.add_burst(burst, true);
    rest.plan_disturbance(4, item.abort_time);
    rest.commit(4, 0.0, 1, false, true);
    rest.settle(0.12, 0.03);
    rest.commit(4, item.abort_time, 2, true, false);

    wr::Record aborted;
    aborted.words[0] = 1u | (static_cast<uint64_t>(WR_RS_ABORTED) << 4) | (4ULL << 8) | (1ULL << 16);
    aborted.words[2] = WR_REC_FLAG_IN_PROGRESS;
    rest.observe(aborted, item.abort_time + 0.001);
    for (int n = 0; n < item.records; ++n) {
      wr::Record record = good();
      record.words[0] = (record.words[0] & ~(0xFFFFFFFFULL << 16)) | (static_cast<uint64_t>(item.epoch) << 16) |
                        (static_cast<uint64_t>(n + 1) << 32);
      rest.observe(record, 1.0);
    }
    rest.finish(1.0, true);
    check((count > 0) == item.caught, std::string(item.name) + (count && !item.caught ? ": " + text : std::string()));
    if (!item.caught && item.records == 1) check(rest.decoded_after_abort() == 1, "rest counted");
  }

  // An abort gets exactly one ABORTED record with the old epoch
  {
    int count = 0;
    wr::Scoreboard aborts([&count](const std::string&) { ++count; }, [](const std::string&) {});
    aborts.commit(9, 0.0, 1, false, true);
    aborts.plan_disturbance(9, 0.2);
    aborts.commit(9, 0.2, 2, true, false);
    aborts.settle(0.12, 0.03);
    wr::Record record;
    record.ring = 1;
    record.words[0] = 1u | (static_cast<uint64_t>(WR_RS_ABORTED) << 4) | (9ULL << 8) | (1ULL << 16);
    aborts.observe(record, 0.3);
    aborts.finish(0.3, true);
    check(count == 0 && aborts.aborted() == 1, "aborted record with the old epoch passes");
    aborts.observe(record, 0.3);
    check(count > 0, "second aborted record without an abort caught");
  }
}

// Es/N0 of strong bursts against the field's full scale
void test_strong_esn0() {
  std::printf("strong Es/N0\n");
  struct Reading {
    double true_db;
    uint32_t field;
    bool passes;
    const char* name;
  };
  const Reading readings[] = {
      {30.0, 0xFFFF, true, "30 dB at full scale passes"},
      {30.0, 0xB53C, true, "30 dB at 22.58 dB passes"},
      {30.0, 0xB500, false, "30 dB at 22.57 dB caught"},
      {30.0, 0x0100, false, "30 dB wrapped to 0 dB caught"},
      {22.0, 0x8000, true, "22 dB at 21.07 dB passes"},
      {22.0, 0xF000, false, "22 dB at 23.80 dB caught"},
      {21.0, 0x46CC, false, "21 dB at 18.5 dB caught"},
      {20.5, 0x5000, true, "20.5 dB at 19.03 dB passes"},
      {24.0, 0xFFFF, true, "24 dB at full scale passes"},
  };
  for (const Reading& reading : readings)
    check(wr::esn0_within(reading.true_db, wr::esn0_field_db(reading.field)) == reading.passes, reading.name);
  check(std::fabs(wr::esn0_full_scale_db() - 24.08) < 0.005, "full scale 24.08 dB");
}

// Both antennas of one burst: own level, phase, rotation and fade, and a dead antenna
void test_two_antennas() {
  std::printf("two antennas\n");
  wr::Rng rng(61);
  wr::BurstSpec burst;
  burst.channel = 7;
  burst.rate = 5;
  burst.start = 0.001;
  burst.frame = random_frame(rng, 8);
  burst.amplitude = 400.0;
  burst.on_b = true;
  burst.amplitude_b = 200.0;
  burst.phase = 0.3;
  burst.phase_b = 2.0;
  burst.rotation_hz = 2.0;
  burst.fade_db = -6.0;
  wr::BurstGenerator a(71, 0.0, 0);
  wr::BurstGenerator b(72, 0.0, 1);
  a.add_burst(burst);
  b.add_burst(burst);
  wr::InterfererSpec interferer;
  interferer.channel = 20;
  interferer.modulated = false;
  interferer.esn0_db = 90.0;
  interferer.antenna = 1;
  a.add_interferer(interferer);
  b.add_interferer(interferer);

  // Compare the antennas symbol by symbol with the carrier removed
  const double end = wr::BurstGenerator::end_time(burst);
  const std::vector<Complex> samples_a = capture(a, end + 0.001);
  const std::vector<Complex> samples_b = capture(b, end + 0.001);
  const int symbols = wr::burst_symbols(8);
  const std::vector<Complex> symbols_a = matched_symbols(samples_a, burst, symbols);
  const std::vector<Complex> symbols_b = matched_symbols(samples_b, burst, symbols);
  auto relative = [&](int symbol) { return symbols_b[symbol] / symbols_a[symbol]; };
  const Complex first = relative(2);
  const Complex last = relative(symbols - 3);
  const double elapsed = (symbols - 5) / wr::symbol_rate(burst.rate);
  const double expected_turn = std::remainder(2.0 * kPi * burst.rotation_hz * elapsed, 2.0 * kPi);
  std::printf("  B over A at the start %.3f at %.3f rad, at the end %.3f, turned by %.3f rad (expected %.3f)\n",
              std::abs(first), std::arg(first), std::abs(last), std::remainder(std::arg(last) - std::arg(first), 2.0 * kPi),
              expected_turn);
  check(std::fabs(std::abs(first) - 0.5) < 0.03, "B's own level");
  check(std::fabs(std::remainder(std::arg(first) - (burst.phase_b - burst.phase), 2.0 * kPi)) < 0.05, "B's own phase");
  check(std::fabs(std::remainder(std::arg(last) - std::arg(first) - expected_turn, 2.0 * kPi)) < 0.05,
        "relative phase turns at the set rate");
  check(std::fabs(20.0 * std::log10(std::abs(last) / std::abs(first)) + 6.0) < 0.3, "B fades by 6 dB over the burst");

  // The interferer on B alone, and a dead B with noise only
  double power_a = 0.0;
  double power_b = 0.0;
  for (size_t n = samples_a.size() - 500; n < samples_a.size(); ++n) {
    power_a += std::norm(samples_a[n]);
    power_b += std::norm(samples_b[n]);
  }
  check(power_a < 1.0 && power_b > 100.0, "an interferer on antenna B stays off antenna A");
  wr::BurstSpec dead = burst;
  dead.on_b = false;
  wr::BurstGenerator noise_only(73, 30.0, 1);
  noise_only.add_burst(dead);
  const std::vector<Complex> silent = capture(noise_only, 0.05);
  double power = 0.0;
  for (const Complex& value : silent) power += std::norm(value);
  power /= static_cast<double>(silent.size());
  check(std::fabs(power / (2.0 * 30.0 * 30.0) - 1.0) < 0.05, "a dead antenna carries its noise alone");
  check(std::fabs(wr::combined_esn0_db(10.0, 10.0) - 13.01) < 0.01, "combined Es/N0 adds the linear ratios");
  check(std::fabs(wr::esn0_b_at(burst, end) - (burst.esn0_b_db - 6.0)) < 1.0e-9, "B's Es/N0 at the end of a fade");
}

// Stream source shifts, mutes and spacing
void test_stream_shift() {
  std::printf("stream source shift and mute\n");
  wr::BurstGenerator generator(33, 20.0);
  wr::StreamSource source(generator, 6, 0);
  source.set_min_gap(16);
  source.start(0);
  std::vector<uint64_t> cycles;
  for (uint64_t cycle = 0; cycle < 40000; ++cycle) {
    if (cycle == 10000) source.set_shift(400);
    if (cycle == 20000) source.set_shift(0);
    if (cycle == 25000) source.set_muted(true);
    if (cycle == 30000) source.set_muted(false);
    uint8_t tvalid = 0;
    uint32_t tdata = 0;
    source.drive(cycle, false, tvalid, tdata);
    if (source.observe(cycle, tvalid, true)) cycles.push_back(cycle);
  }
  uint64_t shortest = ~0ULL;
  for (size_t n = 1; n < cycles.size(); ++n) shortest = std::min(shortest, cycles[n] - cycles[n - 1]);
  const uint64_t index = source.last_index();
  check(shortest >= 16, "at least the set gap between transfers when catching up");
  check(index == 40000 * 1000 / 78125 || index + 1 == 40000 * 1000 / 78125, "the air time runs on through a mute");
  check(source.dropped() >= 63 && source.dropped() <= 65, "samples that fall due while muted are dropped");
}

// Pairing by count: slips, loss, re-pairing and lane B, on hand-made arrival times
void test_pairing() {
  std::printf("pairing model\n");
  constexpr uint64_t kSpacing = 78;

  // A at a steady spacing, and B's samples, in order, at a lateness of some cycles (early
  // when negative) or missing; both are fed to the model in time order
  struct Run {
    wr::PairingModel model;
  };
  auto run = [&](const std::function<int64_t(uint64_t)>& late, const std::function<bool(uint64_t)>& send,
                 uint64_t samples, bool enable) {
    Run state;
    if (enable) state.model.set_enable(900, 0.0, true);
    std::vector<std::pair<uint64_t, int64_t>> events;  // cycle, then -1 for A or B's index
    int64_t previous = 0;
    for (uint64_t n = 0; n < samples; ++n) {
      const auto cycle = static_cast<int64_t>(1000 + n * kSpacing);
      events.push_back({static_cast<uint64_t>(cycle), -1});
      if (!send(n)) continue;
      previous = std::max(cycle + late(n), previous + 16);
      events.push_back({static_cast<uint64_t>(previous), static_cast<int64_t>(n)});
    }
    std::stable_sort(events.begin(), events.end(),
                     [](const std::pair<uint64_t, int64_t>& x, const std::pair<uint64_t, int64_t>& y) {
                       return x.first < y.first || (x.first == y.first && x.second < y.second);
                     });
    uint64_t a_index = 0;
    for (const auto& [cycle, what] : events) {
      if (what < 0) state.model.a_sample(cycle, static_cast<double>(a_index++) / wr::kSampleRate);
      else state.model.b_sample(static_cast<uint64_t>(what), cycle);
    }
    state.model.advance(1000 + samples * kSpacing + 10000);
    return state;
  };
  const auto always = [](uint64_t) { return true; };
  const auto on_time = [](uint64_t) { return int64_t{0}; };

  const Run aligned = run(on_time, always, 3200, true);
  check(aligned.model.paired() && aligned.model.slips_possible() == 0 && aligned.model.starts() == 1,
        "aligned streams stay paired without a slip");
  const Run late_short = run([](uint64_t n) { return int64_t{n >= 1000 && n < 1024 ? 4 * 78 : 0}; }, always, 3200, true);
  check(late_short.model.slips_possible() == 0 && late_short.model.paired(), "B four samples late is waited for");
  const Run late_long = run([](uint64_t n) { return int64_t{n >= 1000 && n < 1010 ? 13 * 78 : 0}; }, always, 3200, true);
  check(late_long.model.slips_certain() >= 1 && late_long.model.slips_possible() <= 2 && late_long.model.paired() &&
            late_long.model.losses() == 0,
        "B thirteen samples late across a frame end slips once or twice and stays paired");
  const Run stopped = run(on_time, [](uint64_t n) { return n < 1000 || n >= 2000; }, 3200, true);
  std::printf("  stop of 1,000 samples: %llu to %llu slips, %llu losses, %llu starts\n",
              static_cast<unsigned long long>(stopped.model.slips_certain()),
              static_cast<unsigned long long>(stopped.model.slips_possible()),
              static_cast<unsigned long long>(stopped.model.losses()), static_cast<unsigned long long>(stopped.model.starts()));
  check(stopped.model.slips_certain() == 16 && stopped.model.slips_possible() <= 17 && stopped.model.losses() == 1 &&
            stopped.model.starts() == 2 && stopped.model.paired(),
        "a long stop slips B_LOSS_FRAMES times, is declared lost and re-pairs");
  check(stopped.model.lane_over(1100 / wr::kSampleRate, 1900 / wr::kSampleRate) == wr::LaneB::kAbsent &&
            stopped.model.lane_over(2200 / wr::kSampleRate, 3000 / wr::kSampleRate) == wr::LaneB::kPresent &&
            stopped.model.lane_over(500 / wr::kSampleRate, 1500 / wr::kSampleRate) == wr::LaneB::kUnsure,
        "lane B absent in the outage and present after the re-pairing");

  // B running ahead at a gap of 16 cycles until it leads by the given count, then on time again
  auto ahead_by = [](int64_t lead) {
    return [lead](uint64_t n) {
      if (n < 1000 || n >= 1200) return int64_t{0};
      return -std::min(static_cast<int64_t>(n - 1000) * (78 - 16), lead * 78);
    };
  };
  const Run far = run(ahead_by(40), always, 3200, true);
  std::printf("  40 samples ahead: %llu to %llu slips, %llu losses, %llu starts\n",
              static_cast<unsigned long long>(far.model.slips_certain()),
              static_cast<unsigned long long>(far.model.slips_possible()),
              static_cast<unsigned long long>(far.model.losses()), static_cast<unsigned long long>(far.model.starts()));
  check(far.model.slips_certain() >= 1, "B more than 32 samples ahead is dropped and slips");
  const Run near = run(ahead_by(20), always, 3200, true);
  check(near.model.slips_possible() == 0, "B 20 samples ahead waits in the skew buffer");

  // Disabled B is never counted, and a start waits for B's first sample
  const Run disabled = run([](uint64_t) { return int64_t{10 * 78}; }, [](uint64_t n) { return n > 400; }, 800, false);
  check(!disabled.model.paired() && disabled.model.slips_possible() == 0, "no slips with B_ENABLE clear");
  const Run late_start = run(on_time, [](uint64_t n) { return n >= 800; }, 1600, true);
  check(late_start.model.slips_possible() <= 1 && late_start.model.starts() == 1 && late_start.model.paired(),
        "no slips before B first starts");
}

// Combined records: ANTENNA, Es/N0 as the sum, B share, and the search fields in floor units
void test_combined_records() {
  std::printf("combined records\n");
  wr::Rng rng(43);
  wr::BurstSpec burst;
  burst.channel = 6;
  burst.rate = 5;
  burst.start = 0.05;
  burst.frame = random_frame(rng, 8);
  burst.esn0_db = 10.0;
  burst.on_b = true;
  burst.esn0_b_db = 10.0;
  const double sync_end = wr::BurstGenerator::sync_end_time(burst);
  const auto sample = static_cast<uint64_t>(std::ceil(sync_end * wr::kSampleRate)) - 1;
  auto record_with = [&](double esn0_db, int share) {
    wr::Record record;
    record.words[0] = 1u | (static_cast<uint64_t>(WR_RS_DECODED) << 4) | (6ULL << 8) | (2ULL << 13) | (1ULL << 16) |
                      (static_cast<uint64_t>(burst.frame.node) << 48) | (8ULL << 56);
    record.words[1] = static_cast<uint64_t>(static_cast<double>(sample) * 1.0e9 / wr::kSampleRate);
    record.words[2] = (static_cast<uint64_t>(256.0 * std::pow(10.0, esn0_db / 10.0)) << 32) |
                      (static_cast<uint64_t>(share) << 48) | WR_REC_FLAG_HAS_PAYLOAD;
    record.words[3] = 40000ULL | (8100ULL << 32);
    record.payload = burst.frame.payload;
    return record;
  };
  auto errors_for = [&](const wr::Record& record, wr::LaneB lane) {
    int count = 0;
    std::string last;
    wr::Scoreboard board([&](const std::string& text) { ++count, last = text; }, [](const std::string&) {});
    board.stamp_of = [](uint64_t index) { return static_cast<double>(index) * 1.0e9 / wr::kSampleRate; };
    board.lane_b_of = [lane](const wr::ExpectedBurst&) { return lane; };
    board.add_burst(burst, true);
    board.commit(6, 0.0, 1, false, true, wr::kAntennaCombined);
    board.settle(0.12, 0.03);
    board.observe(record, 1.0);
    if (count) std::printf("  caught: %s\n", last.c_str());
    return count;
  };
  check(errors_for(record_with(13.0, 128), wr::LaneB::kPresent) == 0, "combined record at the sum of the Es/N0 passes");
  check(errors_for(record_with(10.0, 128), wr::LaneB::kPresent) > 0, "Es/N0 of A alone with B present caught");
  check(errors_for(record_with(13.0, 170), wr::LaneB::kPresent) > 0, "B share 42 off caught");
  check(errors_for(record_with(13.0, 150), wr::LaneB::kPresent) == 0, "B share 22 off passes");
  check(errors_for(record_with(10.0, 0), wr::LaneB::kAbsent) == 0, "lane B absent: A's Es/N0 and share 0 pass");
  check(errors_for(record_with(10.0, 128), wr::LaneB::kAbsent) > 0, "share with lane B absent caught");
  check(errors_for(record_with(13.0, 0), wr::LaneB::kAbsent) > 0, "sum with lane B absent caught");
  check(errors_for(record_with(10.0, 0), wr::LaneB::kUnsure) == 0 && errors_for(record_with(13.0, 128), wr::LaneB::kUnsure) == 0,
        "either truth passes while lane B is undecided");
  wr::Record exponent = record_with(13.0, 128);
  exponent.words[2] |= 3ULL << 59;
  check(errors_for(exponent, wr::LaneB::kPresent) > 0, "exponent in a combined record caught");
  wr::Record floor = record_with(13.0, 128);
  floor.words[3] = 40000ULL | (9000ULL << 32);
  check(errors_for(floor, wr::LaneB::kPresent) > 0, "floor above two antennas' floor units caught");
  wr::Record antenna = record_with(13.0, 128);
  antenna.words[0] &= ~(3ULL << 13);
  check(errors_for(antenna, wr::LaneB::kPresent) > 0, "ANTENNA A under a combined epoch caught");
}

// Aided bins, the Aided flag and bursts sent to fail
void test_aided_records() {
  std::printf("aided records\n");
  check(wr::aided_centre_bin(wr::nco_word(300.0), 128) == 10 && wr::aided_centre_bin(wr::nco_word(-300.0), 128) == -10,
        "aided centre bin at 128 points");
  check(wr::aided_centre_bin(wr::nco_word(15.625), 128) == 1, "a half bin rounds up");
  check(wr::aided_half_width(32, 128) == 2 && wr::aided_half_width(16, 2048) == 16 && wr::aided_half_width(15, 128) == 0,
        "aided half width");

  wr::Rng rng(43);
  wr::BurstSpec burst;
  burst.channel = 11;
  burst.rate = 5;
  burst.start = 0.05;
  burst.frame = random_frame(rng, 8);
  burst.esn0_db = 12.0;
  burst.carrier_hz = 310.0;
  const double sync_end = wr::BurstGenerator::sync_end_time(burst);
  const auto sample = static_cast<uint64_t>(std::ceil(sync_end * wr::kSampleRate)) - 1;
  auto record = [&](bool aided) {
    wr::Record made;
    made.ring = 1;
    made.words[0] = 1u | (aided ? WR_REC_AIDED : 0) | (static_cast<uint64_t>(WR_RS_DECODED) << 4) | (11ULL << 8) |
                    (1ULL << 16) | (static_cast<uint64_t>(burst.frame.node) << 48) | (8ULL << 56);
    made.words[1] = static_cast<uint64_t>(static_cast<double>(sample) * 1.0e9 / wr::kSampleRate + 20000.0);
    made.words[2] = wr::nco_word(312.0) | (static_cast<uint64_t>(256.0 * std::pow(10.0, 1.2)) << 32) |
                    WR_REC_FLAG_HAS_PAYLOAD;
    made.payload = burst.frame.payload;
    return made;
  };
  auto errors_for = [&](bool aid_enable, double aid_hz, int expect_aided, bool aided) {
    int count = 0;
    wr::Scoreboard board([&count](const std::string&) { ++count; }, [](const std::string&) {});
    board.stamp_of = [](uint64_t at) { return static_cast<double>(at) * 1.0e9 / wr::kSampleRate; };
    board.add_burst(burst, true);
    board.bursts(11).front().aided = expect_aided;
    wr::ChannelSettings settings;
    settings.aid_enable = aid_enable;
    settings.aid_range = 32;
    settings.aid_frequency = wr::nco_word(aid_hz);
    board.commit(11, 0.0, 1, false, true, wr::kAntennaA, &settings);
    board.settle(0.12, 0.03);
    board.observe(record(aided), 1.0);
    board.finish(1.0, true);
    return count;
  };
  check(errors_for(true, 300.0, 1, true) == 0, "Aided record within the aided bins passes");
  check(errors_for(false, 300.0, -1, true) > 0, "Aided flag with AID_ENABLE clear caught");
  check(errors_for(true, -300.0, -1, true) > 0, "Aided flag with the carrier outside the aided bins caught");
  check(errors_for(true, 300.0, 1, false) > 0, "missing Aided flag caught");
  check(errors_for(true, 300.0, 0, true) > 0, "unexpected Aided flag caught");

  // An aided burst must be decoded even when a commit makes it uncertain
  {
    int count = 0;
    wr::Scoreboard board([&count](const std::string&) { ++count; }, [](const std::string&) {});
    board.add_burst(burst, true);
    board.bursts(11).front().aided = 1;
    board.plan_disturbance(11, 0.04);
    board.settle(0.12, 0.03);
    board.finish(1.0, true);
    check(count == 1, "aided burst without a record caught near a commit");
  }

  // A burst hidden by the quiet time must not be decoded
  {
    int count = 0;
    wr::Scoreboard board([&count](const std::string&) { ++count; }, [](const std::string&) {});
    board.stamp_of = [](uint64_t at) { return static_cast<double>(at) * 1.0e9 / wr::kSampleRate; };
    board.add_burst(burst, true);
    board.bursts(11).front().hidden = true;
    board.commit(11, 0.0, 1, false, true);
    board.settle(0.12, 0.03);
    board.finish(1.0, true);
    check(count == 0, "hidden burst without a record passes");
    board.observe(record(false), 1.0);
    check(count > 0, "decoded hidden burst caught");
  }

  // An ABORTED record never carries the flag
  {
    int count = 0;
    wr::Scoreboard board([&count](const std::string&) { ++count; }, [](const std::string&) {});
    wr::ChannelSettings settings;
    settings.aid_enable = true;
    board.commit(11, 0.0, 1, false, true, wr::kAntennaA, &settings);
    board.commit(11, 0.5, 2, true, false, wr::kAntennaA, &settings);
    wr::Record aborted;
    aborted.ring = 1;
    aborted.words[0] = 1u | WR_REC_AIDED | (static_cast<uint64_t>(WR_RS_ABORTED) << 4) | (11ULL << 8) | (1ULL << 16);
    board.observe(aborted, 0.6);
    check(count > 0, "Aided flag on an ABORTED record caught");
  }

  // A burst sent to fail gives exactly one NO_TIMING or NO_SYNC record
  auto failures_for = [&](const std::vector<int>& statuses) {
    int count = 0;
    wr::Scoreboard board([&count](const std::string&) { ++count; }, [](const std::string&) {});
    board.add_burst(burst, true);
    board.bursts(11).front().fails = true;
    board.commit(11, 0.0, 1, false, true);
    board.settle(0.12, 0.03);
    uint16_t sequence = 0;
    for (int status : statuses) {
      wr::Record header;
      header.ring = 1;
      header.words[0] = 1u | (static_cast<uint64_t>(status) << 4) | (11ULL << 8) | (1ULL << 16) |
                        (static_cast<uint64_t>(sequence++) << 32);
      board.observe(header, 0.2);
    }
    board.finish(1.0, true);
    return count;
  };
  check(failures_for({WR_RS_NO_SYNC}) == 0, "one NO_SYNC record of a failed burst passes");
  check(failures_for({WR_RS_NO_TIMING, WR_RS_NO_SYNC}) > 0, "second record of a failed burst caught");
  check(failures_for({}) > 0, "failed burst without a record caught");
  check(failures_for({WR_RS_LOST_LOCK}) > 0, "LOST_LOCK for a failed burst caught");
}

// Node memory model: values over spans, CLEAR and UPDATE against updates, and the fresh rule
void test_node_model() {
  std::printf("node memory model\n");
  check(wr::node_fresh(true, 100, 100, 0) && wr::node_fresh(true, 100, 103, 3) && !wr::node_fresh(true, 100, 104, 3),
        "fresh by age");
  check(!wr::node_fresh(true, 100, 90, 0x7FFFFF) && wr::node_fresh(true, 100, 90, 0) && !wr::node_fresh(false, 1, 1, 0),
        "a TIME in the future is stale unless MAX_AGE is 0");
  check(wr::node_time(0x1900000000ULL) == 100, "TIME is bits 53:30 of the stamp");

  auto value = [](uint32_t frequency, uint32_t time) {
    wr::NodeValue made;
    made.valid = true;
    made.frequency = frequency;
    made.time = time;
    return made;
  };
  auto reading = [](bool valid, uint32_t frequency, uint32_t time) {
    wr::NodeReading made;
    made.valid = valid;
    made.frequency = valid ? frequency : 0;
    made.has_time = true;
    made.time = valid ? time : 0;
    return made;
  };

  wr::NodeMemory memory;
  memory.update(1.0, 1.0, 5, value(0x100, 7));
  check(memory.check(5, 2.0, reading(true, 0x100, 7)).empty(), "update seen after it");
  check(!memory.check(5, 0.5, reading(true, 0x100, 7)).empty(), "update not seen before it");
  check(!memory.check(5, 2.0, reading(true, 0x101, 7)).empty(), "wrong frequency caught");
  check(!memory.check(5, 2.0, reading(true, 0x100, 8)).empty(), "wrong TIME caught");

  // An update whose span covers a CLEAR may fall on either side
  memory.clear(3.0);
  memory.update(2.9, 3.1, 6, value(0x200, 9));
  check(memory.check(6, 4.0, reading(true, 0x200, 9)).empty() && memory.check(6, 4.0, reading(false, 0, 0)).empty(),
        "update across CLEAR allows both");
  check(memory.check(5, 4.0, reading(false, 0, 0)).empty() && !memory.check(5, 4.0, reading(true, 0x100, 7)).empty(),
        "CLEAR empties an entry");

  // A host write after an update stands, one before it is overwritten
  memory.update(5.0, 5.0, 7, value(0x300, 1));
  memory.write(5.5, 7, value(0x301, 2));
  check(memory.values(7, 6.0).size() == 1 && memory.check(7, 6.0, reading(true, 0x301, 2)).empty(),
        "host write after an update stands");

  // Updates with UPDATE clear are lost
  memory.set_update_enable(7.0, false);
  memory.update(7.5, 7.5, 8, value(0x400, 3));
  memory.set_update_enable(8.0, true);
  check(memory.check(8, 9.0, reading(false, 0, 0)).empty(), "update with UPDATE clear lost");

  // A read over a span sees every state within it
  memory.update(10.0, 10.0, 9, value(0x500, 4));
  memory.update(10.2, 10.2, 9, value(0x501, 4));
  memory.update(10.4, 10.4, 9, value(0x502, 4));
  check(memory.check(9, 9.9, 10.5, reading(true, 0x501, 4)).empty() &&
            memory.check(9, 9.9, 10.5, reading(false, 0, 0)).empty() &&
            !memory.check(9, 10.3, 10.5, reading(true, 0x500, 4)).empty(),
        "a span admits every state within it and no earlier one");

  // A value learned from the stimulus allows its tolerance
  wr::NodeValue learned = value(wr::nco_word(150.0), 100);
  learned.tolerance_hz = 12.0;
  learned.time_slack = 1;
  memory.update(11.0, 11.0, 10, learned);
  check(memory.check(10, 12.0, reading(true, wr::nco_word(160.0), 101)).empty() &&
            !memory.check(10, 12.0, reading(true, wr::nco_word(165.0), 100)).empty(),
        "tolerance of a learned value");

  memory.reset(13.0);
  check(memory.check(7, 14.0, reading(false, 0, 0)).empty(), "reset empties the memory");
}

// Register map matches the header
void test_register_map() {
  std::printf("register map\n");
  const std::vector<wr::RegisterSpec> map = wr::register_map();
  check(map.size() == 36 + 4 * 14 + 32 * 13, "register count");
  check(wr::register_mapped(wr::kRegBStatus) && wr::register_mapped(WR_NODE_WRITE) && !wr::register_mapped(0x0094),
        "antenna B and node registers mapped");
  check(wr::register_mapped(WR_CHAN_STATUS(31) + WR_CHAN_ACTIVE_LOOP), "last status register mapped");
  check(!wr::register_mapped(0x001C) && !wr::register_mapped(0x1018) && !wr::register_mapped(0x201C) &&
            !wr::register_mapped(0x2400),
        "holes unmapped");
  check(wr::register_wait_limit(WR_NODE_FREQ, false) == 6 && wr::register_wait_limit(WR_NODE_FREQ, true) == 0 &&
            wr::register_wait_limit(WR_NODE_LOAD, true) == 6 && wr::register_wait_limit(WR_NODE_TIME, false) == 0,
        "wait states of the node memory accesses");
  wr::ChannelSettings aid;
  check(aid.aid_word() == WR_AID_RESET && aid.aid_freq() == WR_AID_FREQ_RESET, "AID words encode to the reset values");
  aid.set_aid_word(0x12343F01u);
  check(aid.aid_enable && aid.aid_range == 63 && aid.aid_threshold == 0x1234 && aid.aid_word() == 0x12343F01u,
        "AID word round trip");
  wr::ChannelSettings settings;
  check(settings.cfg_word() == WR_CFG_RESET && settings.search_word() == WR_SEARCH_RESET &&
            settings.loop_word() == WR_LOOP_RESET,
        "default settings encode to the reset values");
  const wr::ChannelSettings decoded = wr::ChannelSettings::from_words(0x00400735u, 0x1800012Cu, 0x12345678u, 0x4321u);
  check(decoded.cfg_word() == 0x00400735u && decoded.search_word() == 0x1800012Cu && decoded.loop_word() == 0x4321u,
        "settings round trip");
  const wr::ChannelSettings combined = wr::ChannelSettings::from_words(0x02400735u, 0x1800012Cu, 0x12345678u, 0x54321u);
  check(combined.antenna == wr::kAntennaCombined && combined.combine_span == 5 && combined.cfg_word() == 0x02400735u &&
            combined.loop_word() == 0x54321u,
        "ANTENNA and COMBINE_SPAN round trip");
  check(wr::antenna_acts_as(3) == wr::kAntennaA, "ANTENNA 3 acts as A");
}

}  // namespace

int main() {
  test_crc();
  test_encoder();
  test_round_trip();
  test_nco();
  test_spectrum();
  test_ideal_receiver();
  test_other_signals();
  test_dc_and_quantiser();
  test_stream_source();
  test_apb();
  test_axi_memory();
  test_scoreboard();
  test_strong_esn0();
  test_register_map();
  test_two_antennas();
  test_stream_shift();
  test_pairing();
  test_combined_records();
  test_aided_records();
  test_node_model();
  std::printf("%d checks, %d failed\n", checks, failures);
  std::printf("%s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
