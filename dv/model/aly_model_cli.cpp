// Aylsham-LSD model command line

#include <array>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <fstream>
#include <iostream>
#include <set>
#include <sstream>
#include <string>
#include <unordered_map>

#include "aly_model.h"

using namespace aly_model;

namespace {

// sparse byte memory in 4 KB pages, unwritten bytes read as zero
class SparseMemory {
 public:
  void write(uint32_t address, uint8_t value) { page(address)[address & 4095u] = value; }

  uint8_t read(uint32_t address) const {
    const auto found = pages_.find(address >> 12);
    return found == pages_.end() ? 0 : found->second[address & 4095u];
  }

 private:
  std::array<uint8_t, 4096>& page(uint32_t address) {
    auto found = pages_.find(address >> 12);
    if (found == pages_.end()) found = pages_.emplace(address >> 12, std::array<uint8_t, 4096>{}).first;
    return found->second;
  }

  std::unordered_map<uint32_t, std::array<uint8_t, 4096>> pages_;
};

struct JobFile {
  BuildConfig build;
  RegisterState registers;
  std::array<uint32_t, 8> descriptor{};
  uint32_t sequence = 0;
  unsigned slot = 0;
  SparseMemory memory;
  std::set<uint32_t> error_beats;
};

uint32_t parse_number(const std::string& text) {
  return static_cast<uint32_t>(std::stoll(text, nullptr, 0));
}

JobFile read_job(std::istream& input) {
  JobFile job;
  bool have_descriptor = false;
  std::string line;
  int line_number = 0;
  while (std::getline(input, line)) {
    ++line_number;
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key) || key[0] == '#') continue;

    std::string a, b, c, d, e, f;
    if (key == "build") {
      fields >> a >> b >> c >> d >> e >> f;
      job.build.layers_max = parse_number(a);
      job.build.antennas = parse_number(b);
      job.build.engines = parse_number(c);
      job.build.kbest_max = parse_number(d);
      job.build.prb_limit = parse_number(e);
      job.build.dfts = parse_number(f) != 0;
    } else if (key == "registers") {
      fields >> a >> b >> c;
      job.registers.noise_floor_mant = static_cast<uint16_t>(parse_number(a));
      job.registers.noise_floor_exp = static_cast<int8_t>(std::stoi(b, nullptr, 0));
      job.registers.llr_clip = static_cast<uint8_t>(parse_number(c) & 0x7Fu);
    } else if (key == "descriptor") {
      for (auto& word : job.descriptor) {
        if (!(fields >> a)) throw std::runtime_error("descriptor needs 8 words");
        word = parse_number(a);
      }
      have_descriptor = true;
    } else if (key == "sequence") {
      fields >> a;
      job.sequence = parse_number(a);
    } else if (key == "slot") {
      fields >> a;
      job.slot = parse_number(a) & 63u;
    } else if (key == "memory") {
      fields >> a;
      uint32_t address = parse_number(a);
      while (fields >> b) job.memory.write(address++, static_cast<uint8_t>(std::stoul(b, nullptr, 16)));
    } else if (key == "error") {
      fields >> a;
      job.error_beats.insert(parse_number(a) & ~31u);
    } else {
      throw std::runtime_error("line " + std::to_string(line_number) + ": unknown key " + key);
    }
  }
  if (!have_descriptor) throw std::runtime_error("no descriptor line");
  return job;
}

void write_result(std::ostream& output, const JobResult& result) {
  char text[16];
  output << "record";
  for (uint32_t word : result.record) {
    std::snprintf(text, sizeof text, " 0x%08x", word);
    output << text;
  }
  output << "\n";
  for (int codeword = 0; codeword < 2; ++codeword) {
    const auto& stream = result.llr[codeword];
    output << "llr" << codeword << " " << stream.size() << "\n";
    for (size_t i = 0; i < stream.size(); ++i) {
      std::snprintf(text, sizeof text, "%02x", static_cast<uint8_t>(stream[i]));
      output << text << ((i % 32 == 31 || i + 1 == stream.size()) ? "\n" : " ");
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2 || argc > 3) {
    std::cerr << "usage: aly_model_cli <job file or -> [result file]\n";
    return 2;
  }
  try {
    JobFile job;
    if (std::string(argv[1]) == "-") {
      job = read_job(std::cin);
    } else {
      std::ifstream input(argv[1]);
      if (!input) throw std::runtime_error(std::string("cannot open ") + argv[1]);
      job = read_job(input);
    }

    const MemoryRead memory = [&job](uint32_t address) { return job.memory.read(address); };
    const BeatError beat_error = [&job](uint32_t address) {
      return job.error_beats.count(address & ~31u) != 0;
    };
    const JobResult result = run_job(job.build, job.registers, job.descriptor, job.sequence,
                                     job.slot, memory, beat_error);

    if (argc == 3) {
      std::ofstream output(argv[2]);
      if (!output) throw std::runtime_error(std::string("cannot write ") + argv[2]);
      write_result(output, result);
    } else {
      write_result(std::cout, result);
    }
  } catch (const std::exception& error) {
    std::cerr << "aly_model_cli: " << error.what() << "\n";
    return 1;
  }
  return 0;
}
