// Aylsham-LSD model job loop

#include "aly_model.h"
#include "aly_model_real.h"

#include "aly_detect.h"
#include "aly_dfts.h"
#include "aly_job.h"
#include "aly_memory.h"
#include "aly_norm.h"

namespace aly_model {

namespace {

constexpr uint32_t kHeaderBytes = 32;

uint32_t record_word0(unsigned tag, unsigned status, unsigned field) {
  return (tag & 0xFFFFu) | ((status & 7u) << 16) | ((field & 0xFFu) << 24);
}

DetectSettings detect_settings(const JobParams& job, const RegisterState& registers) {
  DetectSettings settings;
  settings.layers = job.layers;
  settings.linear = !detected_by_kbest(job);
  settings.seed = job.seed && !settings.linear;
  settings.k = kbest_size(job.kbest_code);
  settings.llr_scale = job.llr_scale;
  settings.llr_clip = registers.llr_clip & 0x7F;
  for (int l = 0; l < job.layers; ++l) settings.mods[l] = layer_modulation(job, l);
  return settings;
}

// one channel group of a symbol, noise-normalized
template <typename T>
ChannelGroup<T> read_group(BeatReader& reader, const SymbolScale<T>& scale, uint32_t ch_block,
                           int group_index, int layers, int antennas) {
  const uint32_t record_bytes = 4u * antennas;
  ChannelGroup<T> group;
  group.antennas = antennas;
  group.layers = layers;
  for (int l = 0; l < layers; ++l)
    for (int a = 0; a < antennas; ++a) {
      int in_phase = 0;
      int quadrature = 0;
      reader.sample(ch_block + (group_index * layers + l) * record_bytes + 4 * a, in_phase,
                    quadrature);
      group.h_re[a][l] = normalize_component<T>(in_phase, scale.mant, scale.ch_shift);
      group.h_im[a][l] = normalize_component<T>(quadrature, scale.mant, scale.ch_shift);
    }
  return group;
}

// one received RE, noise-normalized
template <typename T>
Received<T> read_received(BeatReader& reader, const SymbolScale<T>& scale, uint32_t re_block,
                          int subcarrier, int antennas) {
  const uint32_t record_bytes = 4u * antennas;
  const uint32_t re_record = re_block + kHeaderBytes + subcarrier * record_bytes;
  Received<T> received;
  for (int a = 0; a < antennas; ++a) {
    int in_phase = 0;
    int quadrature = 0;
    reader.sample(re_record + 4 * a, in_phase, quadrature);
    received.y_re[a] = normalize_component<T>(in_phase, scale.mant, scale.re_shift);
    received.y_im[a] = normalize_component<T>(quadrature, scale.mant, scale.re_shift);
  }
  return received;
}

// LLRs of one RE or time sample to the codeword streams
template <typename T>
void append_llrs(const JobParams& job, const DetectSettings& settings,
                 const Detection<T>& detection, std::array<std::vector<T>, 2>& streams) {
  for (int l = 0; l < job.layers; ++l) {
    auto& stream = streams[codeword_of_layer(job, l)];
    for (int b = 0; b < mod_bits(settings.mods[l]); ++b) stream.push_back(detection.llr[l][b]);
  }
}

// Detect every RE of a valid job and append its LLRs to the codeword
// streams. Returns whether a beat read had an error response.
template <typename T>
bool detect_job(const BuildConfig& build, const RegisterState& registers,
                const JobParams& job, const MemoryRead& memory,
                const BeatError& beat_error,
                std::array<std::vector<T>, 2>& streams) {
  const DetectSettings settings = detect_settings(job, registers);
  const int antennas = build.antennas;
  const int subcarriers = 12 * job.prb;
  const int granularity = gran_size(job.gran_code);
  BeatReader reader(memory, beat_error);

  for (int symbol = 0; symbol < job.symbols; ++symbol) {
    const uint32_t re_block = job.re_base + symbol * job.re_stride;
    const uint32_t ch_block = job.ch_base + symbol * job.ch_stride;

    // header and scale of this symbol
    const SymbolHeader header = reader.header(re_block);
    const SymbolScale<T> scale =
        symbol_scale<T>(header, registers.noise_floor_mant, registers.noise_floor_exp);

    // DFT-spread: the whole symbol, then its time samples in order
    if (job.mode_dfts) {
      DftsInput<T> input;
      input.granularity = granularity;
      for (int g = 0; g < subcarriers / granularity; ++g)
        input.groups.push_back(read_group<T>(reader, scale, ch_block, g, job.layers, antennas));
      for (int k = 0; k < subcarriers; ++k)
        input.received.push_back(read_received<T>(reader, scale, re_block, k, antennas));
      dfts_detect_symbol<T>(settings, input,
                            [&](const DftsSymbol<T>&, int, const WhiteSample<T>&,
                                const Detection<T>& detection) {
                              append_llrs<T>(job, settings, detection, streams);
                            });
      continue;
    }

    GroupState<T> state;
    for (int k = 0; k < subcarriers; ++k) {
      // channel group at its first subcarrier
      if (k % granularity == 0)
        state = prepare_group<T>(
            settings,
            read_group<T>(reader, scale, ch_block, k / granularity, job.layers, antennas));

      // received RE and its LLRs
      const Received<T> received = read_received<T>(reader, scale, re_block, k, antennas);
      append_llrs<T>(job, settings, detect<T>(settings, state, received), streams);
    }
  }
  return reader.read_error();
}

}  // namespace

JobResult run_job(const BuildConfig& build, const RegisterState& registers,
                  const std::array<uint32_t, 8>& descriptor, uint32_t sequence,
                  unsigned slot, const MemoryRead& memory,
                  const BeatError& beat_error) {
  JobResult result;
  const JobParams job = parse_descriptor(descriptor);
  result.record[1] = sequence;
  result.record[4] = slot & 63u;

  // invalid jobs read nothing and write no LLRs
  const int field = validate_descriptor(build, descriptor);
  if (field != 0) {
    result.record[0] = record_word0(job.tag, 1, field);
    return result;
  }

  std::array<std::vector<int64_t>, 2> streams;
  const bool read_error =
      detect_job<int64_t>(build, registers, job, memory, beat_error, streams);
  for (int codeword = 0; codeword < 2; ++codeword)
    for (int64_t value : streams[codeword])
      result.llr[codeword].push_back(static_cast<int8_t>(value));

  result.record[0] = record_word0(job.tag, read_error ? 2 : 0, 0);
  result.record[2] = static_cast<uint32_t>(result.llr[0].size());
  result.record[3] = static_cast<uint32_t>(result.llr[1].size());
  result.record[4] |= read_error ? (1u << 8) : 0u;
  return result;
}

RealJobResult run_job_real(const BuildConfig& build, const RegisterState& registers,
                           const std::array<uint32_t, 8>& descriptor,
                           const MemoryRead& memory) {
  RealJobResult result;
  if (validate_descriptor(build, descriptor) != 0) return result;
  const BeatError no_errors = [](uint32_t) { return false; };
  detect_job<double>(build, registers, parse_descriptor(descriptor), memory, no_errors,
                     result.llr);
  result.valid = true;
  return result;
}

}  // namespace aly_model
