// =============================================================================
// uf_tb.cpp  Unit testbench of cq_uf against a sequential root table
// =============================================================================

#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vuf_wrap.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Build sizes (MAX_DISTANCE 17)
// -----------------------------------------------------------------------------
constexpr int MAX_DISTANCE = 17;
constexpr int HALF_MAX     = (MAX_DISTANCE - 1) / 2;
constexpr int STAB_MAX     = (MAX_DISTANCE * MAX_DISTANCE - 1) / 2;

enum Op { UF_FIND = 0, UF_DEFECT = 1, UF_UNION = 2, UF_BOUNDARY = 3 };

struct Vertex {
  int layer = 0;
  int row   = 0;
  int k     = 0;
  int addr  = 0;
};

Vertex make_vertex(int graph, int layer, int row, int k) {
  int pos = graph == 0 ? row * HALF_MAX + k : (row - 1) * (HALF_MAX + 1) + k;
  return Vertex{layer, row, k, layer * STAB_MAX + pos};
}

std::vector<Vertex> live_vertices(int graph, int distance, int layers) {
  std::vector<Vertex> list;
  int half = distance / 2;
  for (int t = 0; t < layers; t++) {
    if (graph == 0) {
      for (int row = 0; row <= distance; row++)
        for (int k = 0; k < half; k++) list.push_back(make_vertex(0, t, row, k));
    } else {
      for (int row = 1; row < distance; row++)
        for (int k = 0; k <= half; k++) list.push_back(make_vertex(1, t, row, k));
    }
  }
  return list;
}

// -----------------------------------------------------------------------------
// Sequential reference of the root table
// -----------------------------------------------------------------------------
struct RootState {
  int    root         = 0;
  int    size         = 0;
  int    parity       = 0;
  bool   boundary     = false;
  bool   anchor_valid = false;
  Vertex anchor;
  int    anchor_edge  = 0;
  int    lowest_layer = 0;
};

struct Response {
  Op        op     = UF_FIND;
  Vertex    a;
  Vertex    b;
  int       edge   = 0;
  bool      member = false;
  bool      defect = false;
  RootState root;
  bool      joined = false;
  int       delta  = 0;
};

class RootTable {
 public:
  void clear() { nodes_.clear(); }

  Response apply(Op op, const Vertex& a, const Vertex& b, int edge) {
    Response rsp;
    rsp.op   = op;
    rsp.a    = a;
    rsp.b    = b;
    rsp.edge = edge;
    switch (op) {
      case UF_DEFECT: {
        Node& node = nodes_[a.addr];
        node = Node();
        node.vertex = a;
        node.parent = a.addr;
        node.defect = true;
        node.state.root = a.addr;
        node.state.size = 1;
        node.state.parity = 1;
        node.state.lowest_layer = a.layer;
        rsp.delta  = 1;
        rsp.member = true;
        rsp.defect = true;
        rsp.root   = node.state;
        break;
      }
      case UF_FIND: {
        auto it = nodes_.find(a.addr);
        rsp.member = it != nodes_.end();
        if (rsp.member) {
          rsp.defect = it->second.defect;
          rsp.root   = nodes_[find(a.addr)].state;
        }
        break;
      }
      case UF_UNION: {
        int ra = find(a.addr);
        int before = active(ra);
        auto it = nodes_.find(b.addr);
        if (it == nodes_.end()) {
          Node& node = nodes_[b.addr];
          node = Node();
          node.vertex = b;
          node.parent = ra;
          RootState& state = nodes_[ra].state;
          state.size++;
          state.lowest_layer = std::min(state.lowest_layer, b.layer);
          rsp.joined = true;
          rsp.root   = state;
          rsp.delta  = active(ra) - before;
        } else {
          int rb = find(b.addr);
          if (rb == ra) {
            rsp.root  = nodes_[ra].state;
            rsp.delta = 0;
          } else {
            before += active(rb);
            RootState& sa = nodes_[ra].state;
            RootState& sb = nodes_[rb].state;
            int keep = ra, gone = rb;
            if (sb.size > sa.size || (sb.size == sa.size && rb < ra)) {
              keep = rb;
              gone = ra;
            }
            RootState& sk = nodes_[keep].state;
            RootState& sg = nodes_[gone].state;
            sk.size += sg.size;
            sk.parity ^= sg.parity;
            sk.boundary = sk.boundary || sg.boundary;
            if (sg.anchor_valid && (!sk.anchor_valid || lower(sg.anchor, sg.anchor_edge, sk.anchor, sk.anchor_edge))) {
              sk.anchor_valid = true;
              sk.anchor = sg.anchor;
              sk.anchor_edge = sg.anchor_edge;
            }
            sk.lowest_layer = std::min(sk.lowest_layer, sg.lowest_layer);
            nodes_[gone].parent = keep;
            rsp.root  = sk;
            rsp.delta = active(keep) - before;
          }
        }
        break;
      }
      case UF_BOUNDARY: {
        int ra = find(a.addr);
        int before = active(ra);
        RootState& state = nodes_[ra].state;
        state.boundary = true;
        if (!state.anchor_valid || lower(a, edge, state.anchor, state.anchor_edge)) {
          state.anchor_valid = true;
          state.anchor = a;
          state.anchor_edge = edge;
        }
        rsp.root  = state;
        rsp.delta = active(ra) - before;
        break;
      }
    }
    return rsp;
  }

  bool member(int addr) const { return nodes_.count(addr) != 0; }

  std::vector<Vertex> members() const {
    std::vector<Vertex> list;
    for (const auto& entry : nodes_) list.push_back(entry.second.vertex);
    return list;
  }

 private:
  struct Node {
    Vertex    vertex;
    int       parent = 0;
    bool      defect = false;
    RootState state;
  };

  static bool lower(const Vertex& v, int e, const Vertex& w, int f) {
    if (v.addr != w.addr) return v.addr < w.addr;
    return e < f;
  }

  int find(int addr) {
    while (nodes_[addr].parent != addr) addr = nodes_[addr].parent;
    return addr;
  }

  int active(int root) { return nodes_[root].state.parity && !nodes_[root].state.boundary ? 1 : 0; }

  std::map<int, Node> nodes_;
};

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
struct Request {
  Op     op = UF_FIND;
  Vertex a;
  Vertex b;
  int    edge = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vuf_wrap(context)) {}
  ~Bench() { dut_->final(); }

  std::mt19937_64 rng{1};
  uint64_t        cycle = 0;
  int             errors = 0;
  int             shown  = 0;

  void reset() {
    idle_inputs();
    dut_->rst_n = 0;
    for (int i = 0; i < 8; i++) tick();
    dut_->rst_n = 1;
    uint64_t start = cycle;
    for (;;) {
      settle();
      if (dut_->init_done) break;
      tick();
      if (cycle - start > 200000) {
        report("init_done never rose");
        return;
      }
    }
  }

  // One decode: defects, then growth requests, then finds from both ports
  struct Plan {
    std::vector<Request> lane;
    std::vector<Request> peel_finds;
    std::vector<Request> lane_finds;
    double               idle = 0.0;
  };

  bool run_decode(Plan& plan, RootTable& table, uint64_t& requests, uint64_t& busy_cycles) {
    dut_->decode_start = 1;
    tick();
    dut_->decode_start = 0;
    table.clear();

    uint64_t start = cycle;
    if (!drive(plan.lane, {}, table, plan.idle)) return false;
    if (!drive(plan.lane_finds, plan.peel_finds, table, plan.idle)) return false;
    busy_cycles += cycle - start;
    requests += plan.lane.size() + plan.lane_finds.size() + plan.peel_finds.size();
    tick();
    return true;
  }

 private:
  void idle_inputs() {
    dut_->decode_start = 0;
    dut_->lane_valid   = 0;
    dut_->peel_valid   = 0;
  }

  void settle() {
    dut_->clk = 0;
    dut_->eval();
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    cycle++;
  }

  void report(const std::string& text) {
    errors++;
    if (shown++ < 20) std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
  }

  static void put_lane(Vuf_wrap* dut, const Request& req) {
    dut->lane_op      = req.op;
    dut->lane_a_layer = req.a.layer;
    dut->lane_a_row   = req.a.row;
    dut->lane_a_k     = req.a.k;
    dut->lane_a_addr  = req.a.addr;
    dut->lane_b_layer = req.b.layer;
    dut->lane_b_row   = req.b.row;
    dut->lane_b_k     = req.b.k;
    dut->lane_b_addr  = req.b.addr;
    dut->lane_edge    = req.edge;
  }

  static void put_peel(Vuf_wrap* dut, const Request& req) {
    dut->peel_layer = req.a.layer;
    dut->peel_row   = req.a.row;
    dut->peel_k     = req.a.k;
    dut->peel_addr  = req.a.addr;
  }

  struct Seen {
    bool member, defect, parity, boundary, anchor_valid, joined;
    int  root, size, anchor_layer, anchor_row, anchor_k, anchor_addr, anchor_edge, lowest_layer, delta;
  };

  Seen lane_seen() const {
    return Seen{dut_->lane_member != 0,      dut_->lane_defect != 0,   dut_->lane_parity != 0,
                dut_->lane_boundary != 0,    dut_->lane_anchor_valid != 0, dut_->lane_joined != 0,
                static_cast<int>(dut_->lane_root),         static_cast<int>(dut_->lane_size),
                static_cast<int>(dut_->lane_anchor_layer), static_cast<int>(dut_->lane_anchor_row),
                static_cast<int>(dut_->lane_anchor_k),     static_cast<int>(dut_->lane_anchor_addr),
                static_cast<int>(dut_->lane_anchor_edge),  static_cast<int>(dut_->lane_lowest_layer),
                signed3(dut_->lane_active_delta)};
  }

  Seen peel_seen() const {
    return Seen{dut_->peel_member != 0,      dut_->peel_defect != 0,   dut_->peel_parity != 0,
                dut_->peel_boundary != 0,    dut_->peel_anchor_valid != 0, dut_->peel_joined != 0,
                static_cast<int>(dut_->peel_root),         static_cast<int>(dut_->peel_size),
                static_cast<int>(dut_->peel_anchor_layer), static_cast<int>(dut_->peel_anchor_row),
                static_cast<int>(dut_->peel_anchor_k),     static_cast<int>(dut_->peel_anchor_addr),
                static_cast<int>(dut_->peel_anchor_edge),  static_cast<int>(dut_->peel_lowest_layer),
                signed3(dut_->peel_active_delta)};
  }

  static int signed3(int value) { return (value & 4) ? (value & 7) - 8 : (value & 7); }

  static const char* op_name(Op op) {
    static const char* names[] = {"FIND", "DEFECT", "UNION", "BOUNDARY"};
    return names[op];
  }

  void compare(const char* port, const Response& expect, const Seen& seen) {
    std::string diff;
    auto check = [&diff](const char* name, long want, long got) {
      if (want != got) diff += std::string(" ") + name + " " + std::to_string(want) + "/" + std::to_string(got);
    };
    bool root_fields = false;
    switch (expect.op) {
      case UF_DEFECT:
        check("active_delta", expect.delta, seen.delta);
        break;
      case UF_FIND:
        check("member", expect.member, seen.member);
        if (expect.member) {
          check("defect", expect.defect, seen.defect);
          root_fields = true;
        }
        break;
      case UF_UNION:
        check("joined", expect.joined, seen.joined);
        check("active_delta", expect.delta, seen.delta);
        root_fields = true;
        break;
      case UF_BOUNDARY:
        check("active_delta", expect.delta, seen.delta);
        root_fields = true;
        break;
    }
    if (root_fields) {
      const RootState& r = expect.root;
      check("root", r.root, seen.root);
      check("size", r.size, seen.size);
      check("parity", r.parity, seen.parity);
      check("boundary", r.boundary, seen.boundary);
      check("lowest_layer", r.lowest_layer, seen.lowest_layer);
      check("anchor_valid", r.anchor_valid, seen.anchor_valid);
      if (r.anchor_valid) {
        check("anchor_addr", r.anchor.addr, seen.anchor_addr);
        check("anchor_layer", r.anchor.layer, seen.anchor_layer);
        check("anchor_row", r.anchor.row, seen.anchor_row);
        check("anchor_k", r.anchor.k, seen.anchor_k);
        check("anchor_edge", r.anchor_edge, seen.anchor_edge);
      }
    }
    if (!diff.empty()) {
      char head[160];
      std::snprintf(head, sizeof(head), "%s %s a=%d b=%d e=%d (want/got):", port, op_name(expect.op), expect.a.addr,
                    expect.b.addr, expect.edge);
      report(head + diff);
    }
  }

  bool drive(const std::vector<Request>& lane, const std::vector<Request>& peel, RootTable& table, double idle) {
    size_t lane_next = 0, peel_next = 0;
    std::deque<Response> lane_wait, peel_wait;
    std::uniform_real_distribution<double> uniform(0, 1);
    uint64_t quiet = 0;

    bool lane_offer = false, peel_offer = false;
    while (lane_next < lane.size() || peel_next < peel.size() || !lane_wait.empty() || !peel_wait.empty()) {
      // a stalled request stays offered until taken
      lane_offer = lane_next < lane.size() && (lane_offer || uniform(rng) >= idle);
      peel_offer = peel_next < peel.size() && (peel_offer || uniform(rng) >= idle);
      dut_->lane_valid = lane_offer;
      dut_->peel_valid = peel_offer;
      if (lane_offer) put_lane(dut_.get(), lane[lane_next]);
      if (peel_offer) put_peel(dut_.get(), peel[peel_next]);
      settle();

      bool progress = false;
      if (dut_->lane_rsp_valid) {
        if (lane_wait.empty()) report("lane response without request");
        else {
          compare("lane", lane_wait.front(), lane_seen());
          lane_wait.pop_front();
        }
        progress = true;
      }
      if (dut_->peel_rsp_valid) {
        if (peel_wait.empty()) report("peel response without request");
        else {
          compare("peel", peel_wait.front(), peel_seen());
          peel_wait.pop_front();
        }
        progress = true;
      }
      if (lane_offer && dut_->lane_ready) {
        const Request& req = lane[lane_next++];
        lane_wait.push_back(table.apply(req.op, req.a, req.b, req.edge));
        lane_offer = false;
        progress = true;
      }
      if (peel_offer && dut_->peel_ready) {
        const Request& req = peel[peel_next++];
        peel_wait.push_back(table.apply(UF_FIND, req.a, req.a, 0));
        peel_offer = false;
        progress = true;
      }
      tick();

      quiet = progress ? 0 : quiet + 1;
      if (quiet > 5000) {
        report("no progress for 5000 cycles");
        dut_->lane_valid = 0;
        dut_->peel_valid = 0;
        return false;
      }
    }
    dut_->lane_valid = 0;
    dut_->peel_valid = 0;
    return true;
  }

  std::unique_ptr<Vuf_wrap> dut_;
};

// -----------------------------------------------------------------------------
// Request plans
// -----------------------------------------------------------------------------
struct Markers {
  std::vector<Vertex> list;
};

Bench::Plan make_plan(std::mt19937_64& rng, int distance, int layers, double density, int find_share,
                      double idle, const Markers& markers, bool seed_markers, bool tiny) {
  std::uniform_real_distribution<double> uniform(0, 1);
  int graph = static_cast<int>(rng() & 1);
  std::vector<Vertex> live = live_vertices(graph, distance, layers);
  Bench::Plan plan;
  plan.idle = idle;

  std::vector<Vertex> members;
  std::map<int, bool> is_member;
  for (const Vertex& v : live) {
    if (uniform(rng) < density) {
      plan.lane.push_back(Request{UF_DEFECT, v, v, 0});
      members.push_back(v);
      is_member[v.addr] = true;
    }
  }
  if (seed_markers) {
    for (const Vertex& v : markers.list) {
      if (is_member.count(v.addr)) continue;
      plan.lane.push_back(Request{UF_DEFECT, v, v, 0});
      members.push_back(v);
      is_member[v.addr] = true;
    }
  }
  if (members.empty()) {
    const Vertex& v = live[rng() % live.size()];
    plan.lane.push_back(Request{UF_DEFECT, v, v, 0});
    members.push_back(v);
    is_member[v.addr] = true;
  }

  int slice = static_cast<int>(live.size() / static_cast<size_t>(layers));
  int ops = tiny ? 4 : static_cast<int>(3 * members.size()) + 16;
  for (int i = 0; i < ops; i++) {
    int roll = static_cast<int>(rng() % 100);
    const Vertex& a = members[rng() % members.size()];
    if (roll < find_share) {
      const Vertex& v = uniform(rng) < 0.5 ? members[rng() % members.size()] : live[rng() % live.size()];
      plan.lane.push_back(Request{UF_FIND, v, v, 0});
    } else if (roll < find_share + 15) {
      plan.lane.push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
    } else {
      // neighbours in time or space of a, or any live vertex
      Vertex b;
      int pick = static_cast<int>(rng() % 4);
      int index = 0;
      for (size_t n = 0; n < live.size(); n++)
        if (live[n].addr == a.addr) index = static_cast<int>(n);
      if (pick == 0 && index + slice < static_cast<int>(live.size())) b = live[index + slice];
      else if (pick == 1 && index - slice >= 0) b = live[index - slice];
      else if (pick == 2 && index + 1 < static_cast<int>(live.size())) b = live[index + 1];
      else b = live[rng() % live.size()];
      if (b.addr == a.addr) continue;
      plan.lane.push_back(Request{UF_UNION, a, b, 0});
      if (!is_member.count(b.addr)) {
        members.push_back(b);
        is_member[b.addr] = true;
      }
    }
  }

  for (const Vertex& v : markers.list) plan.lane.push_back(Request{UF_FIND, v, v, 0});

  int finds = tiny ? 2 : static_cast<int>(members.size()) + 4;
  for (int i = 0; i < finds; i++) {
    const Vertex& v = uniform(rng) < 0.8 ? members[rng() % members.size()] : live[rng() % live.size()];
    if (i & 1) plan.peel_finds.push_back(Request{UF_FIND, v, v, 0});
    else plan.lane_finds.push_back(Request{UF_FIND, v, v, 0});
  }
  return plan;
}

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  bench.reset();

  RootTable table;
  Markers   none;
  Markers   markers;
  for (int i = 0; i < 6; i++) {
    int layer = static_cast<int>(bench.rng() % (2 * MAX_DISTANCE));
    markers.list.push_back(make_vertex(0, layer, static_cast<int>(bench.rng() % 18), static_cast<int>(bench.rng() % 8)));
  }

  struct Outcome {
    std::string name;
    bool        pass;
  };
  std::vector<Outcome> outcomes;
  auto run = [&](const std::string& name, int decodes, int distance, double idle, bool tag_wrap, bool rate) {
    int errors_before = bench.errors;
    uint64_t requests = 0, busy = 0;
    bool alive = true;
    int done = 0;
    for (int n = 0; n < decodes && alive; n++) {
      int layers = 1 + static_cast<int>(bench.rng() % (2 * distance));
      double density = tag_wrap ? 0.05 : (bench.rng() % 8 == 0 ? 0.6 : 0.04 + 0.1 * (bench.rng() % 3));
      if (distance == 17 && !rate) density *= 0.5;
      int find_share = rate ? 20 : 40;
      Bench::Plan plan = make_plan(bench.rng, distance, tag_wrap ? 2 : layers, density, find_share, idle,
                                   tag_wrap ? markers : none, tag_wrap && n == 0, tag_wrap);
      alive = bench.run_decode(plan, table, requests, busy);
      done++;
    }
    bool pass = alive && bench.errors == errors_before && requests > 0 && done == decodes;
    if (rate)
      std::printf("  %s: %llu requests in %llu cycles, %.3f requests per cycle\n", name.c_str(),
                  static_cast<unsigned long long>(requests), static_cast<unsigned long long>(busy),
                  busy ? static_cast<double>(requests) / static_cast<double>(busy) : 0.0);
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
    outcomes.push_back(Outcome{name, pass});
  };

  run("uf_random_d3", 300, 3, 0.25, false, false);
  run("uf_random_d5", 200, 5, 0.25, false, false);
  run("uf_random_d17", 30, 17, 0.25, false, false);
  // 70,000 decodes cross any generation tag of up to 16 bits
  run("uf_tag_wrap", 70000, 3, 0.0, true, false);
  run("uf_rate_d3", 50, 3, 0.0, false, true);
  run("uf_rate_d5", 50, 5, 0.0, false, true);
  run("uf_rate_d17", 10, 17, 0.0, false, true);

  int passed = 0, failed = 0;
  for (const Outcome& outcome : outcomes) (outcome.pass ? passed : failed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed || passed == 0 ? 1 : 0;
}
