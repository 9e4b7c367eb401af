#include "Vjf_lsc_campaign_top.h"
#include "Vjf_lsc_campaign_top__Syms.h"
#include "verilated.h"
#include "verilated_syms.h"

#include <unistd.h>

#include <algorithm>
#include <csignal>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

namespace {

// a run still going this many edges past its own limit is a harness fault
constexpr uint64_t LIMIT_MARGIN = 20000;
constexpr unsigned WALL_SECONDS = 120;
constexpr const char* DUT_SCOPE = "TOP.jf_lsc_campaign_top.dut";

struct Flop {
  uint8_t* data;
  uint32_t element_bytes;
  int width;
  int depth;
};

struct Target {
  Flop flop;
  int element;
  int bit;
  bool held;
};

[[noreturn]] void fail(const std::string& text) {
  fprintf(stderr, "campaign: %s\n", text.c_str());
  exit(2);
}

std::map<std::string, std::pair<int, int>> read_flops(const std::string& path) {
  std::map<std::string, std::pair<int, int>> flops;
  std::ifstream in(path);
  if (!in) fail("flop list " + path + " is missing");
  std::string name;
  int width, depth;
  while (in >> name >> width >> depth) flops[name] = {width, depth};
  if (flops.empty()) fail("no flops in " + path);
  return flops;
}

Flop find_flop(VerilatedContext& context, const std::string& name, int width, int depth) {
  size_t dot = name.rfind('.');
  std::string scope = std::string(DUT_SCOPE) + (dot == std::string::npos ? "" : "." + name.substr(0, dot));
  std::string var = dot == std::string::npos ? name : name.substr(dot + 1);
  const VerilatedScope* found = context.scopeFind(scope.c_str());
  VerilatedVar* v = found ? found->varFind(var.c_str()) : nullptr;
  if (!v) fail("flop " + name + " is not public in the model");
  return {static_cast<uint8_t*>(v->datap()), v->entSize(), width, depth};
}

bool get_bit(const Target& t) {
  const uint8_t* base = t.flop.data + size_t(t.flop.element_bytes) * (t.element < 0 ? 0 : t.element);
  return (base[t.bit / 8] >> (t.bit % 8)) & 1;
}

void set_bit(const Target& t, bool value) {
  uint8_t* base = t.flop.data + size_t(t.flop.element_bytes) * (t.element < 0 ? 0 : t.element);
  if (value)
    base[t.bit / 8] |= uint8_t(1u << (t.bit % 8));
  else
    base[t.bit / 8] &= uint8_t(~(1u << (t.bit % 8)));
}

void watchdog(int) {
  const char text[] = "campaign: run passed the wall-clock watchdog\n";
  ssize_t ignored = write(2, text, sizeof text - 1);
  (void)ignored;
  _exit(4);
}

}  // namespace

// jf_lsc_campaign +OUT=<record> +LIMIT=<edges> [--flops <list> --edge <e> --duration <d> <flop:element:bit>...]
int main(int argc, char** argv) {
  std::string flop_list;
  uint64_t upset_edge = 0;
  uint64_t duration = 0;
  uint64_t limit = 100000;
  std::vector<std::string> names;
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    if (arg == "--flops" && k + 1 < argc) {
      flop_list = argv[++k];
    } else if (arg == "--edge" && k + 1 < argc) {
      upset_edge = std::stoull(argv[++k]);
    } else if (arg == "--duration" && k + 1 < argc) {
      duration = std::stoull(argv[++k]);
    } else if (arg.rfind("+LIMIT=", 0) == 0) {
      limit = std::stoull(arg.substr(7));
    } else if (arg[0] != '+') {
      names.push_back(arg);
    }
  }
  if (!names.empty() && (flop_list.empty() || upset_edge == 0 || duration == 0))
    fail("an upset needs --flops, --edge and --duration");

  signal(SIGALRM, watchdog);
  alarm(WALL_SECONDS);

  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(true);
  auto model = std::make_unique<Vjf_lsc_campaign_top>(&context, "TOP");

  // targets
  std::vector<Target> targets;
  if (!names.empty()) {
    auto flops = read_flops(flop_list);
    for (const std::string& spec : names) {
      std::string name, element, bit;
      std::istringstream fields(spec);
      if (!std::getline(fields, name, ':') || !std::getline(fields, element, ':') || !std::getline(fields, bit))
        fail("unparsed target " + spec);
      auto it = flops.find(name);
      if (it == flops.end()) fail("unknown flop " + name);
      Target t{find_flop(context, name, it->second.first, it->second.second), std::stoi(element), std::stoi(bit),
               false};
      if (t.bit >= t.flop.width || t.element >= std::max(t.flop.depth, 1)) fail("target " + spec + " is out of range");
      targets.push_back(t);
    }
  }

  // reset
  model->clk = 0;
  model->rst_n = 0;
  model->eval();
  for (int k = 0; k < 4; ++k) {
    context.timeInc(5);
    model->clk = 1;
    model->eval();
    context.timeInc(5);
    model->clk = 0;
    model->eval();
  }
  model->rst_n = 1;
  model->eval();

  // edges, the upset held from edge upset_edge for duration edges
  uint64_t edge = 0;
  while (!context.gotFinish()) {
    if (edge > limit + LIMIT_MARGIN) fail("the harness did not end the run by its edge limit");
    context.timeInc(5);
    model->clk = 1;
    model->eval();
    ++edge;
    if (!targets.empty() && edge >= upset_edge && edge < upset_edge + duration) {
      bool changed = false;
      for (Target& t : targets) {
        if (edge == upset_edge) t.held = !get_bit(t);
        if (get_bit(t) != t.held) {
          set_bit(t, t.held);
          changed = true;
        }
      }
      if (changed) model->eval();
    }
    context.timeInc(5);
    model->clk = 0;
    model->eval();
  }
  model->final();
  return 0;
}
