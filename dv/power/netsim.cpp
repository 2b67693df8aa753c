// Zero-delay gate-level replay for power

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

namespace {

enum Kind { COMB = 0, FF = 1, LATCH = 2, ICG = 3, REGFILE = 4, RAM = 5 };

struct Type {
  std::string name;
  int kind = COMB;
  int inputs = 0;
  int outputs = 0;
  unsigned clock_mask = 0;
  unsigned async_mask = 0;
  int both = 0;
  std::vector<uint8_t> clock, next, clear, preset, enable, data;
  std::vector<std::vector<uint8_t>> out;
  int depth = 0, width = 0, address = 0;
};

struct Cell {
  int type;
  int first;  // offset of the pin nets in Model::pins
  int count;  // pin nets in all
  int level = 0;
  uint8_t state = 0;
  uint8_t clock_before = 0;  // one bit per clock pin of a macro
  uint8_t rising = 0;
  int memory = -1;           // macro storage offset
};

struct Model {
  std::vector<Type> types;
  std::vector<Cell> cells;
  std::vector<int> pins;
  std::vector<std::vector<int>> inputs;  // net of every stimulus input bit
  int nets = 0;
};

std::vector<uint8_t> expand(const std::string& hex, int inputs) {
  std::vector<uint8_t> bits(size_t(1) << inputs, 0);
  for (size_t digit = 0; digit < hex.size(); ++digit) {
    const char c = hex[hex.size() - 1 - digit];
    const int value = c <= '9' ? c - '0' : (c | 0x20) - 'a' + 10;
    for (int bit = 0; bit < 4; ++bit)
      if (digit * 4 + bit < bits.size()) bits[digit * 4 + bit] = (value >> bit) & 1;
  }
  return bits;
}

void fail(const std::string& message) {
  fprintf(stderr, "netsim: %s\n", message.c_str());
  exit(1);
}

Model read_model(const char* path) {
  std::ifstream in(path);
  if (!in) fail(std::string("cannot read ") + path);
  Model model;
  std::string word;
  int count;
  in >> word;
  if (word != "netsim") fail("not a model file");
  in >> word >> word >> model.nets >> word >> count;
  for (int t = 0; t < count; ++t) {
    Type type;
    in >> type.kind >> type.name >> type.inputs >> type.outputs;
    std::string a, b, c, d, e, f;
    switch (type.kind) {
      case COMB:
        break;
      case FF:
        in >> type.clock_mask >> type.async_mask >> type.both >> a >> b >> c >> d;
        type.clock = expand(a, type.inputs);
        type.next = expand(b, type.inputs);
        type.clear = expand(c, type.inputs);
        type.preset = expand(d, type.inputs);
        break;
      case LATCH:
        in >> a >> b;
        type.enable = expand(a, type.inputs);
        type.data = expand(b, type.inputs);
        break;
      case ICG:
        break;
      case REGFILE:
      case RAM:
        in >> type.depth >> type.width >> type.address;
        break;
    }
    if (type.kind == COMB || type.kind == FF || type.kind == LATCH) {
      const int state = type.kind == COMB ? 0 : 1;
      for (int o = 0; o < type.outputs; ++o) {
        in >> a;
        type.out.push_back(expand(a, type.inputs + state));
      }
    }
    model.types.push_back(type);
  }
  in >> word >> count;
  std::string line;
  std::getline(in, line);
  for (int c = 0; c < count; ++c) {
    std::getline(in, line);
    std::istringstream fields(line);
    Cell cell;
    fields >> cell.type;
    cell.first = (int)model.pins.size();
    int net;
    while (fields >> net) model.pins.push_back(net);
    cell.count = (int)model.pins.size() - cell.first;
    model.cells.push_back(cell);
  }
  in >> word >> count;
  for (int i = 0; i < count; ++i) {
    int width;
    in >> width;
    std::vector<int> bits(width);
    for (int& bit : bits) in >> bit;
    model.inputs.push_back(bits);
  }
  if (!in) fail("model file ends early");
  return model;
}

// Macro pins are stored as width followed by the bits, least significant first.
struct Bus {
  int first;
  int width;
};

class Simulator {
 public:
  explicit Simulator(Model& model) : m(model) {
    value.assign(m.nets, 0);
    value[1] = 1;
    start.assign(m.nets, 0);
    touched.assign(m.nets, 0);
    toggles.assign(m.nets, 0);
    high.assign(m.nets, 0);
    rise.assign(m.nets, 0);
    queued.assign(m.cells.size(), 0);
    build();
  }

  void apply(int index, const char* hex) {
    const std::vector<int>& bits = m.inputs[index];
    const size_t length = strlen(hex);
    for (size_t bit = 0; bit < bits.size(); ++bit) {
      const size_t digit = bit / 4;
      int v = 0;
      if (digit < length) {
        const char c = hex[length - 1 - digit];
        const int nibble = c <= '9' ? c - '0' : (c | 0x20) - 'a' + 10;
        v = (nibble >> (bit % 4)) & 1;
      }
      set(bits[bit], (uint8_t)v);
    }
  }

  // settle the logic and clock every flop and macro whose clock rose
  void settle() {
    for (int round = 0;; ++round) {
      propagate();
      std::vector<int> triggered;
      for (int cell : clock_candidates) {
        if (clock_edge(cell)) triggered.push_back(cell);
      }
      for (int cell : clock_candidates) candidate[cell] = 0;
      clock_candidates.clear();
      if (triggered.empty()) return;
      if (round > 100) fail("clock edges do not settle");
      capture(triggered);
    }
  }

  // first values of time 0, counted as no toggle
  void initialize() {
    for (size_t cell = 0; cell < m.cells.size(); ++cell) schedule((int)cell);
    propagate();
    for (int cell : clock_candidates) candidate[cell] = 0;
    clock_candidates.clear();
    for (size_t cell = 0; cell < m.cells.size(); ++cell) {
      const Type& type = type_of((int)cell);
      if (type.kind == FF || is_macro(type)) clock_edge((int)cell);
    }
    for (int net : changed) touched[net] = 0;
    changed.clear();
    for (int net = 0; net < m.nets; ++net) rise[net] = 0;
  }

  // count a toggle where a net ends the time step on a new value
  void close_step(uint64_t time) {
    for (int net : changed) {
      touched[net] = 0;
      if (value[net] == start[net]) continue;
      ++toggles[net];
      if (value[net]) rise[net] = time;
      else high[net] += time - rise[net];
    }
    changed.clear();
  }

  void write(const char* path, uint64_t duration) {
    FILE* out = fopen(path, "w");
    if (!out) fail(std::string("cannot write ") + path);
    fprintf(out, "duration %llu\n", (unsigned long long)duration);
    for (int net = 0; net < m.nets; ++net) {
      uint64_t time_high = high[net] + (value[net] ? duration - rise[net] : 0);
      fprintf(out, "%d %llu %llu\n", net, (unsigned long long)toggles[net],
              (unsigned long long)time_high);
    }
    fclose(out);
  }

  uint64_t evaluations = 0;

 private:
  Model& m;
  std::vector<uint8_t> value, start, touched, queued, candidate;
  std::vector<uint64_t> toggles, high, rise;
  std::vector<int> changed, clock_candidates;
  std::vector<int> fanout_first, fanout;      // cells evaluated when a net changes
  std::vector<int> clocked_first, clocked;    // sequential cells clocked by a net
  std::vector<std::vector<int>> buckets;
  std::vector<uint64_t> memory;

  const Type& type_of(int cell) const { return m.types[m.cells[cell].type]; }
  const int* pins_of(int cell) const { return &m.pins[m.cells[cell].first]; }

  bool is_macro(const Type& type) const { return type.kind == REGFILE || type.kind == RAM; }

  // pin positions of a macro's buses
  std::vector<Bus> buses(int cell) const {
    const Cell& c = m.cells[cell];
    std::vector<Bus> found;
    int at = c.first;
    const int end = c.first + c.count;
    while (at < end) {
      const int width = m.pins[at];
      found.push_back({at + 1, width});
      at += 1 + width;
    }
    return found;
  }

  uint64_t bus_value(const Bus& bus) const {
    uint64_t v = 0;
    for (int bit = 0; bit < bus.width; ++bit) v |= uint64_t(value[m.pins[bus.first + bit]]) << bit;
    return v;
  }

  void set(int net, uint8_t v) {
    if (net < 2 || value[net] == v) return;
    if (!touched[net]) {
      touched[net] = 1;
      start[net] = value[net];
      changed.push_back(net);
    }
    value[net] = v;
    for (int i = fanout_first[net]; i < fanout_first[net + 1]; ++i) schedule(fanout[i]);
    for (int i = clocked_first[net]; i < clocked_first[net + 1]; ++i) {
      const int cell = clocked[i];
      if (!candidate[cell]) {
        candidate[cell] = 1;
        clock_candidates.push_back(cell);
      }
    }
  }

  void schedule(int cell) {
    if (queued[cell]) return;
    queued[cell] = 1;
    buckets[m.cells[cell].level].push_back(cell);
  }

  unsigned index_of(int cell, int inputs) const {
    const int* pins = pins_of(cell);
    unsigned index = 0;
    for (int i = 0; i < inputs; ++i) index |= unsigned(value[pins[i]]) << i;
    return index;
  }

  void outputs_from(int cell, unsigned index) {
    const Type& type = type_of(cell);
    const int* pins = pins_of(cell);
    for (int o = 0; o < type.outputs; ++o) set(pins[type.inputs + o], type.out[o][index]);
  }

  void evaluate(int cell) {
    ++evaluations;
    Cell& c = m.cells[cell];
    const Type& type = type_of(cell);
    const unsigned index = index_of(cell, type.inputs);
    switch (type.kind) {
      case COMB:
        outputs_from(cell, index);
        break;
      case FF: {
        const bool clear = type.clear[index], preset = type.preset[index];
        if (clear && preset) c.state = (uint8_t)type.both;
        else if (clear) c.state = 0;
        else if (preset) c.state = 1;
        outputs_from(cell, index | (unsigned(c.state) << type.inputs));
        break;
      }
      case LATCH:
        if (type.enable[index]) c.state = type.data[index];
        outputs_from(cell, index | (unsigned(c.state) << type.inputs));
        break;
      case ICG: {
        // transparent while the clock is low, as the Liberty state table
        const int* pins = pins_of(cell);
        const uint8_t clock = value[pins[0]];
        if (!clock) c.state = value[pins[1]] | value[pins[2]];
        set(pins[3], clock & c.state);
        break;
      }
      default:
        break;
    }
  }

  void propagate() {
    for (size_t level = 0; level < buckets.size(); ++level) {
      // the bucket can grow while it is walked only for cells of a loop
      for (size_t i = 0; i < buckets[level].size(); ++i) {
        const int cell = buckets[level][i];
        queued[cell] = 0;
        evaluate(cell);
      }
      buckets[level].clear();
    }
  }

  // rising edge of the clock function of a flop, or of a macro clock pin
  bool clock_edge(int cell) {
    Cell& c = m.cells[cell];
    const Type& type = type_of(cell);
    if (type.kind == FF) {
      const uint8_t now = type.clock[index_of(cell, type.inputs)];
      const bool edge = now && !(c.clock_before & 1);
      c.clock_before = now;
      return edge;
    }
    const std::vector<Bus> pins = buses(cell);
    uint8_t now = 0;
    if (type.kind == REGFILE) now = uint8_t(value[m.pins[pins[6].first]] | value[m.pins[pins[7].first]] << 1);
    else now = value[m.pins[pins[3].first]];
    const bool edge = (now & ~c.clock_before) != 0;
    c.rising = uint8_t(now & ~c.clock_before);
    c.clock_before = now;
    return edge;
  }

  // Sample every triggered cell before any of them changes, as
  // non-blocking assignments do.
  void capture(const std::vector<int>& triggered) {
    struct Update {
      int cell;
      uint8_t state;
      uint64_t read;
      bool has_read;
    };
    std::vector<Update> updates;
    for (int cell : triggered) {
      Cell& c = m.cells[cell];
      const Type& type = type_of(cell);
      if (type.kind == FF) {
        const unsigned index = index_of(cell, type.inputs);
        if (type.clear[index] || type.preset[index]) continue;
        updates.push_back({cell, type.next[index], 0, false});
        continue;
      }
      const std::vector<Bus> pins = buses(cell);
      uint64_t* words = &memory[c.memory];
      const uint64_t mask = type.width == 64 ? ~0ull : ((1ull << type.width) - 1);
      if (type.kind == REGFILE) {
        // read the old word before the write of the same edge
        Update update{cell, 0, 0, false};
        if ((c.rising & 1) && value[m.pins[pins[1].first]]) {
          const uint64_t address = bus_value(pins[0]);
          update.read = address < (uint64_t)type.depth ? words[address] : 0;
          update.has_read = true;
        }
        if ((c.rising & 2) && value[m.pins[pins[4].first]]) {
          const uint64_t address = bus_value(pins[3]);
          const uint64_t write_mask = bus_value(pins[5]) & mask;
          if (address < (uint64_t)type.depth)
            words[address] = (words[address] & ~write_mask) | (bus_value(pins[2]) & write_mask);
        }
        if (update.has_read) updates.push_back(update);
      } else {
        if (!value[m.pins[pins[4].first]]) continue;
        const uint64_t address = bus_value(pins[0]);
        if (address >= (uint64_t)type.depth) continue;
        if (value[m.pins[pins[1].first]]) {
          words[address] = bus_value(pins[2]) & mask;
        } else {
          updates.push_back({cell, 0, words[address], true});
        }
      }
    }
    for (const Update& update : updates) {
      Cell& c = m.cells[update.cell];
      const Type& type = type_of(update.cell);
      if (type.kind == FF) {
        c.state = update.state;
        outputs_from(update.cell, index_of(update.cell, type.inputs) | (unsigned(c.state) << type.inputs));
      } else {
        const std::vector<Bus> pins = buses(update.cell);
        const Bus& out = pins.back();
        for (int bit = 0; bit < out.width; ++bit)
          set(m.pins[out.first + bit], uint8_t((update.read >> bit) & 1));
      }
    }
  }

  // fanout lists and logic levels
  void build() {
    const int nets = m.nets;
    std::vector<std::vector<int>> readers(nets), clocks(nets);
    std::vector<std::vector<int>> level_inputs(m.cells.size());
    std::vector<int> driver(nets, -1);
    size_t words = 0;
    for (size_t cell = 0; cell < m.cells.size(); ++cell) {
      Cell& c = m.cells[cell];
      const Type& type = m.types[c.type];
      const int* pins = &m.pins[c.first];
      if (is_macro(type)) {
        const std::vector<Bus> pins_of_macro = buses((int)cell);
        const Bus& out = pins_of_macro.back();
        for (int bit = 0; bit < out.width; ++bit) driver[m.pins[out.first + bit]] = (int)cell;
        const std::vector<int> clock_pins = type.kind == REGFILE ? std::vector<int>{6, 7} : std::vector<int>{3};
        for (int pin : clock_pins) clocks[m.pins[pins_of_macro[pin].first]].push_back((int)cell);
        c.memory = (int)words;
        words += type.depth;
        continue;
      }
      for (int i = 0; i < type.inputs; ++i) {
        const bool clock_pin = type.kind == FF && ((type.clock_mask >> i) & 1);
        const bool async_pin = type.kind == FF && ((type.async_mask >> i) & 1);
        if (clock_pin) clocks[pins[i]].push_back((int)cell);
        if (type.kind != FF || async_pin) {
          readers[pins[i]].push_back((int)cell);
          level_inputs[cell].push_back(pins[i]);
        }
      }
      for (int o = 0; o < type.outputs; ++o) driver[pins[type.inputs + o]] = (int)cell;
    }
    memory.assign(words, 0);
    candidate.assign(m.cells.size(), 0);

    // compressed fanout lists
    fanout_first.assign(nets + 1, 0);
    clocked_first.assign(nets + 1, 0);
    for (int net = 0; net < nets; ++net) {
      fanout_first[net + 1] = fanout_first[net] + (int)readers[net].size();
      clocked_first[net + 1] = clocked_first[net] + (int)clocks[net].size();
    }
    for (int net = 0; net < nets; ++net) {
      fanout.insert(fanout.end(), readers[net].begin(), readers[net].end());
      clocked.insert(clocked.end(), clocks[net].begin(), clocks[net].end());
    }

    // Levels by Kahn's algorithm over the combinational paths. Flop and
    // macro outputs start new paths, except through asynchronous set and
    // clear.
    std::vector<int> waiting(m.cells.size(), 0);
    for (size_t cell = 0; cell < m.cells.size(); ++cell) {
      for (int net : level_inputs[cell]) {
        const int from = driver[net];
        if (from >= 0 && !is_macro(m.types[m.cells[from].type]) &&
            !(m.types[m.cells[from].type].kind == FF && !has_async(from)))
          ++waiting[cell];
      }
    }
    std::vector<int> ready;
    for (size_t cell = 0; cell < m.cells.size(); ++cell)
      if (!waiting[cell]) ready.push_back((int)cell);
    size_t done = 0;
    int deepest = 0;
    while (!ready.empty()) {
      const int cell = ready.back();
      ready.pop_back();
      ++done;
      deepest = std::max(deepest, m.cells[cell].level);
      const Type& type = m.types[m.cells[cell].type];
      if (is_macro(type) || (type.kind == FF && !has_async(cell))) continue;
      const int* pins = &m.pins[m.cells[cell].first];
      for (int o = 0; o < type.outputs; ++o) {
        const int net = pins[type.inputs + o];
        for (int i = fanout_first[net]; i < fanout_first[net + 1]; ++i) {
          const int reader = fanout[i];
          m.cells[reader].level = std::max(m.cells[reader].level, m.cells[cell].level + 1);
          if (--waiting[reader] == 0) ready.push_back(reader);
        }
      }
    }
    if (done != m.cells.size())
      fail(std::to_string(m.cells.size() - done) + " cells on combinational loops");
    buckets.resize(deepest + 1);
    printf("netsim: %zu cells, %d nets, %d logic levels, %zu macro words\n", m.cells.size(), nets,
           deepest + 1, words);
  }

  bool has_async(int cell) const { return type_of(cell).async_mask != 0; }
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 5) {
    fprintf(stderr, "usage: netsim MODEL STIMULUS ACTIVITY UNIT\n");
    return 2;
  }
  Model model = read_model(argv[1]);
  Simulator sim(model);
  const char* unit = argv[4];
  const uint64_t cycle_ps = 3000;
  FILE* stimulus = fopen(argv[2], "r");
  if (!stimulus) fail(std::string("cannot read ") + argv[2]);

  // the changes of time 0 give the first values
  static char line[1 << 17];
  static char hex[1 << 17];
  unsigned long long at = 0;
  int index = 0;
  uint64_t changes = 0, now = 0, report = 0;
  bool pending = false;
  auto next = [&]() {
    if (!fgets(line, sizeof line, stimulus)) return false;
    if (sscanf(line, "%llu %d %s", &at, &index, hex) != 3) fail(std::string("bad stimulus line ") + line);
    return true;
  };
  pending = next();
  while (pending && at == 0) {
    if (index < (int)model.inputs.size()) sim.apply(index, hex);
    ++changes;
    pending = next();
  }
  sim.initialize();

  // every later change at its own time
  while (pending) {
    if (at < now) fail("the stimulus goes back in time at " + std::to_string(at) + " ps");
    now = at;
    if (now >= report) {
      printf("replay: %s, cycle %llu\n", unit, (unsigned long long)(now / cycle_ps));
      fflush(stdout);
      report += 10000 * cycle_ps;
    }
    while (pending && at == now) {
      if (index < (int)model.inputs.size()) sim.apply(index, hex);
      ++changes;
      pending = next();
    }
    sim.settle();
    sim.close_step(now);
  }
  sim.write(argv[3], now);
  printf("replay: %s done, %llu changes applied up to %llu ps, %llu cell evaluations\n", unit,
         (unsigned long long)changes, (unsigned long long)now, (unsigned long long)sim.evaluations);
  return 0;
}
