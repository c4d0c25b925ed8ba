// =============================================================================
// uf_tb.cpp  Unit testbench of cq_uf against a sequential root table
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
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
constexpr int LANES        = 4;
constexpr int LAYER_W      = 6;
constexpr int ROW_W        = 5;
constexpr int KIDX_W       = 4;
constexpr int VERTEX_W     = 13;
constexpr int PASS_W       = 8;
constexpr int SIZE_W       = 14;
constexpr int BANKS        = 8;
constexpr int TABLE_DEPTH  = 64;
constexpr int PORTS        = LANES + 1;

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

// Bank map of the root table, as chosen at elaboration
int pick_stride() {
  const int steps[5] = {HALF_MAX - 1, HALF_MAX, HALF_MAX + 1, HALF_MAX + 2, STAB_MAX};
  for (int stride = 1; stride < BANKS; stride += 2) {
    bool good = true;
    for (int step : steps) {
      int words = step >> 3, rest = step & 7;
      if (((rest + stride * words) & 7) == 0) good = false;
      if (rest != 0 && ((rest + stride * (words + 1)) & 7) == 0) good = false;
    }
    if (good) return stride;
  }
  return 0;
}

int bank_of(int addr) { return (addr + pick_stride() * ((addr >> 3) & 7)) & 7; }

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
  int    low_defect   = 0;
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
  int       pass   = 0;
  int       grow_active = -1;
  bool      root_known  = true;
  bool      hinted      = false;
  int       end         = -1;
  int       hint        = -1;
  uint64_t  taken  = 0;
  uint64_t  bound  = 0;
  size_t    slot   = 0;
};

class RootTable {
 public:
  // Growth finds whose activity at the start of their step differs from that
  // of their current root, and those that end at a child tagged with their
  // pass
  uint64_t start_differs = 0;
  uint64_t tagged_child  = 0;

  void clear() {
    nodes_.clear();
    starts_.clear();
  }

  // A growth find reports the activity of its cluster at the start of its
  // step. That start is the table state just before the first union or
  // boundary request of the same pass, so a copy of every member's root and
  // activity is taken there. With no such request ahead of the find, the
  // current root gives the activity. The find stops at the root of its
  // cluster at that start, so the root fields are known only while that
  // vertex is still a root. Peel finds ignore passes.
  Response apply(Op op, const Vertex& a, const Vertex& b, int edge, int pass = 1, bool growth = true) {
    Response rsp;
    rsp.op   = op;
    rsp.a    = a;
    rsp.b    = b;
    rsp.edge = edge;
    if ((op == UF_UNION || op == UF_BOUNDARY) && !starts_.count(pass)) starts_[pass] = snapshot();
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
        node.state.low_defect = a.layer;
        rsp.delta  = 1;
        rsp.member = true;
        rsp.defect = true;
        rsp.root   = node.state;
        break;
      }
      case UF_FIND: {
        auto it = nodes_.find(a.addr);
        rsp.member = it != nodes_.end();
        if (!rsp.member) break;
        rsp.defect = it->second.defect;
        int root = find(a.addr);
        rsp.root = nodes_[root].state;
        if (!growth) break;
        rsp.grow_active = active(root);
        rsp.end = root;
        auto start = starts_.find(pass);
        if (start == starts_.end()) break;
        auto was = start->second.find(a.addr);
        if (was == start->second.end()) {
          rsp.grow_active = 0;
          rsp.root_known  = false;
          rsp.end         = a.addr;
        } else {
          rsp.grow_active = was->second.active;
          rsp.root_known  = nodes_[was->second.root].parent == was->second.root;
          rsp.end         = was->second.root;
        }
        start_differs += rsp.grow_active != active(root) ? 1 : 0;
        tagged_child += rsp.root_known ? 0 : 1;
        break;
      }
      case UF_UNION: {
        if (!member(a.addr)) break;
        rsp.member = true;
        rsp.defect = nodes_[a.addr].defect;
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
            sk.low_defect = std::min(sk.low_defect, sg.low_defect);
            nodes_[gone].parent = keep;
            rsp.root  = sk;
            rsp.delta = active(keep) - before;
          }
        }
        break;
      }
      case UF_BOUNDARY: {
        if (!member(a.addr)) break;
        rsp.member = true;
        rsp.defect = nodes_[a.addr].defect;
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

  int root_of(int addr) { return member(addr) ? find(addr) : -1; }

  // Root of a vertex at the start of the step of a pass, or now when the
  // step has not started
  int start_root(int addr, int pass) {
    if (!member(addr)) return -1;
    auto start = starts_.find(pass);
    if (start == starts_.end()) return find(addr);
    auto was = start->second.find(addr);
    return was == start->second.end() ? -1 : was->second.root;
  }

  int parent(int addr) const { return nodes_.at(addr).parent; }

  // Vertices from addr up to top, both included
  std::vector<int> path(int addr, int top) {
    std::vector<int> list = {addr};
    while (addr != top && nodes_[addr].parent != addr) {
      addr = nodes_[addr].parent;
      list.push_back(addr);
    }
    return list;
  }

  // Links from a vertex to its root, with no halving
  int depth(int addr) {
    if (!member(addr)) return 0;
    int links = 0;
    while (nodes_[addr].parent != addr) {
      addr = nodes_[addr].parent;
      links++;
    }
    return links;
  }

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

  struct Start {
    int root   = 0;
    int active = 0;
  };

  std::map<int, Start> snapshot() {
    std::map<int, Start> start;
    for (const auto& entry : nodes_) {
      int root = find(entry.first);
      start[entry.first] = Start{root, active(root)};
    }
    return start;
  }

  std::map<int, Node>                 nodes_;
  std::map<int, std::map<int, Start>> starts_;
};

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
// A request with fence set is offered by the list driver only once every
// find before it has answered, as pass s+1 starts only after the last token
// of pass s. Unions and boundary requests before it may still be in flight.
struct Request {
  Op     op = UF_FIND;
  Vertex a;
  Vertex b;
  int    edge  = 0;
  int    pass  = -1;
  bool   fence = false;
  bool   hint_valid = false;
  int    hint       = 0;
};

// Without a pass of its own, a request takes one that keeps every find ahead
// of the tags of every union: defects 0, unions and boundaries 1, finds 2
int request_pass(const Request& req) {
  if (req.pass >= 0) return req.pass;
  if (req.op == UF_DEFECT) return 0;
  return (req.op == UF_FIND) ? 2 : 1;
}

// Lane fields are packed into one port, lane 0 in the low bits
template <typename T>
void put_field(T& port, int lane, int width, uint64_t value) {
  uint64_t mask = ((uint64_t{1} << width) - 1) << (lane * width);
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~mask) | ((value << (lane * width)) & mask);
  port = static_cast<T>(word);
}

template <typename T>
int get_field(const T& port, int lane, int width) {
  return static_cast<int>((static_cast<uint64_t>(port) >> (lane * width)) & ((uint64_t{1} << width) - 1));
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vuf_wrap(context)) {}
  ~Bench() { dut_->final(); }

  std::mt19937_64 rng{1};
  uint64_t        cycle = 0;
  uint64_t        sweep_cycles = 0;
  uint64_t        stop_cycle   = 0;
  bool            stopped      = false;
  int             errors = 0;
  int             shown  = 0;
  uint64_t        wraps  = 0;
  uint64_t        held_cycles = 0;

  // Response fields found wrong in the running test, by name
  std::map<std::string, int> wrong_fields;

  // Per-test figures of progress and load
  struct Figures {
    uint64_t latency = 0;
    int      deepest = 0;
    size_t   flight  = 0;
    uint64_t offers  = 0;
    uint64_t stalls  = 0;
  };
  Figures figures;

  // Root hints. With hints set, the list driver gives every lane request a
  // hint when it is loaded, drawn from the reference at that cycle. With
  // end_checked set, a growth find that ends at a tagged child must name
  // that child as its root.
  bool                hints       = false;
  bool                end_checked = false;
  double              stale_share = 0.15;
  double              hint_share  = 0.9;
  std::map<int, int>  last_end;

  struct HintFigures {
    uint64_t finds  = 0;
    uint64_t stale  = 0;
    uint64_t tagged = 0;
    uint64_t links  = 0;
  };
  HintFigures hinted;

  // Port activity of the last burst, from its first offer to its last
  // response
  struct Activity {
    uint64_t                  first = 0;
    uint64_t                  last  = 0;
    std::array<uint64_t, PORTS> taken{};
    uint64_t cycles() const { return last >= first ? last - first + 1 : 0; }
  };
  Activity activity;

  // Lane lists and the peel list of a burst, peel port last
  using Ports = std::array<std::vector<Request>, PORTS>;

  int generation_limit() const { return static_cast<int>(dut_->generation_limit); }

  // Bound on acceptance to response, 65 walks of 6 cycles plus 4 per link of
  // the deepest path named so far in the test. A request can wait behind
  // every older entry of the 32-entry table, each costing at most a lone
  // find of 7 cycles plus 4 per link, which stays well inside it.
  uint64_t progress_bound() const { return (TABLE_DEPTH + 1) * (6 + 4 * static_cast<uint64_t>(figures.deepest)); }

  void start_decode(RootTable& table) {
    dut_->decode_start = 1;
    tick();
    dut_->decode_start = 0;
    table.clear();
    last_end.clear();
  }

  // Lane requests taken in list order, no peel finds
  bool send(const std::vector<Request>& lane, RootTable& table) {
    Rate rate;
    return drive(lane, {}, table, 0.0, rate);
  }

  // Lane requests in list order with peel finds beside them
  bool stream(const std::vector<Request>& lane, const std::vector<Request>& peel, RootTable& table, double idle) {
    Rate rate;
    return drive(lane, peel, table, idle, rate);
  }

  // Every port runs its own list. A free port offers its next request unless
  // it draws an idle cycle, and holds it stable until ready. The ports are
  // not kept in step, so acceptance order across ports is left to the unit.
  // Ready is sampled with every valid low and again with the offers, and
  // the two must agree. The ready bits with the offers are returned.
  int drive_offers(const std::array<bool, PORTS>& offer, const std::function<const Request&(int)>& request) {
    idle_inputs();
    settle();
    int ready_alone = ready_bits();
    uint64_t valid = 0;
    for (int l = 0; l < LANES; l++) {
      if (!offer[l]) continue;
      valid |= uint64_t{1} << l;
      put_lane(l, request(l));
    }
    dut_->lane_valid = static_cast<uint8_t>(valid);
    dut_->peel_valid = offer[LANES];
    if (offer[LANES]) put_peel(request(LANES));
    settle();
    int ready = ready_bits();
    if (ready != ready_alone)
      report("ready " + std::to_string(ready_alone) + " with valid low, " + std::to_string(ready) + " with offers");
    if (ready != 0 && ready != (1 << PORTS) - 1) report("ports disagree on ready: " + std::to_string(ready));
    return ready;
  }

  // Requests in flight, clock edge and progress watchdog
  bool end_cycle(const std::array<std::deque<Response>, PORTS>& wait, bool progress, uint64_t& quiet) {
    size_t flight = 0;
    for (const auto& list : wait) flight += list.size();
    figures.flight = std::max(figures.flight, flight);
    tick();

    quiet = progress ? 0 : quiet + 1;
    if (quiet > 5000) {
      report("no progress for 5000 cycles");
      idle_inputs();
      return false;
    }
    return true;
  }

  // No response may follow the last one
  void check_tail(int tail) {
    idle_inputs();
    for (int n = 0; n < tail; n++) {
      settle();
      if (dut_->lane_rsp_valid || dut_->peel_rsp_valid) report("response after the last request was answered");
      tick();
    }
  }

  bool burst(const Ports& ports, RootTable& table, double idle, int tail = 16) {
    std::array<size_t, PORTS>               next{};
    std::array<bool, PORTS>                 offer{};
    std::array<std::deque<Response>, PORTS> wait;
    std::uniform_real_distribution<double>  uniform(0, 1);
    uint64_t quiet = 0;
    activity = Activity();
    bool first_offer = true;

    auto pending = [&]() {
      for (int p = 0; p < PORTS; p++)
        if (next[p] < ports[p].size() || offer[p] || !wait[p].empty()) return true;
      return false;
    };

    while (pending()) {
      if (stop_cycle != 0 && cycle >= stop_cycle) {
        stopped = true;
        idle_inputs();
        return false;
      }

      for (int p = 0; p < PORTS; p++)
        if (!offer[p] && next[p] < ports[p].size() && uniform(rng) >= idle) offer[p] = true;

      int ready = drive_offers(offer, [&](int p) -> const Request& { return ports[p][next[p]]; });
      for (int p = 0; p < PORTS && first_offer; p++)
        if (offer[p]) {
          activity.first = cycle;
          first_offer = false;
        }

      bool progress = false;
      for (int l = 0; l < LANES; l++) {
        if (!get_field(dut_->lane_rsp_valid, l, 1)) continue;
        retire("lane " + std::to_string(l), wait[l], lane_seen(l));
        activity.last = cycle;
        progress = true;
      }
      if (dut_->peel_rsp_valid) {
        retire("peel", wait[LANES], peel_seen());
        activity.last = cycle;
        progress = true;
      }

      bool offered = false, stalled = false;
      for (int p = 0; p < PORTS; p++) {
        if (!offer[p]) continue;
        offered = true;
        if (!((ready >> p) & 1)) {
          stalled = true;
          continue;
        }
        Request req = ports[p][next[p]++];
        if (p == LANES) req = Request{UF_FIND, req.a, req.a, 0};
        wait[p].push_back(accept(table, req, p < LANES));
        activity.taken[p]++;
        offer[p] = false;
        progress = true;
      }
      figures.offers += offered ? 1 : 0;
      figures.stalls += stalled ? 1 : 0;
      if (!end_cycle(wait, progress, quiet)) return false;
    }
    check_tail(tail);
    return true;
  }

  // A request offered in a fixed cycle of a schedule
  struct Slot {
    uint64_t at   = 0;
    int      port = 0;
    Request  req;
  };

  // Every slot is offered in its own cycle, counted from the first cycle in
  // which the table is ready, and the latency of each slot is returned. A
  // slot that is not taken in its cycle is an error and stays offered.
  bool timed(const std::vector<Slot>& slots, RootTable& table, std::vector<uint64_t>& latency, int tail = 16) {
    std::array<std::deque<size_t>, PORTS>   queue;
    std::array<std::deque<Response>, PORTS> wait;
    std::vector<size_t> order(slots.size());
    for (size_t n = 0; n < slots.size(); n++) order[n] = n;
    std::stable_sort(order.begin(), order.end(), [&slots](size_t x, size_t y) { return slots[x].at < slots[y].at; });
    for (size_t n : order) queue[slots[n].port].push_back(n);
    latency.assign(slots.size(), 0);

    idle_inputs();
    for (int n = 0;; n++) {
      settle();
      if (ready_bits() == (1 << PORTS) - 1) break;
      if (n == 5000) {
        report("table not ready for a timed schedule");
        return false;
      }
      tick();
    }

    uint64_t start = cycle, quiet = 0;
    size_t   answered = 0;
    while (answered < slots.size()) {
      uint64_t now = cycle - start;
      std::array<bool, PORTS> offer{};
      for (int p = 0; p < PORTS; p++) offer[p] = !queue[p].empty() && slots[queue[p].front()].at <= now;

      int ready = drive_offers(offer, [&](int p) -> const Request& { return slots[queue[p].front()].req; });

      bool progress = false;
      for (int p = 0; p < PORTS; p++) {
        bool valid_rsp = p < LANES ? get_field(dut_->lane_rsp_valid, p, 1) != 0 : dut_->peel_rsp_valid != 0;
        if (!valid_rsp) continue;
        std::string name = p < LANES ? "lane " + std::to_string(p) : "peel";
        progress = true;
        if (wait[p].empty()) {
          report(name + " response without request");
          continue;
        }
        const Response& rsp = wait[p].front();
        compare(name, rsp, p < LANES ? lane_seen(p) : peel_seen());
        check_latency(name, rsp);
        latency[rsp.slot] = cycle - rsp.taken;
        answered++;
        wait[p].pop_front();
      }

      for (int p = 0; p < PORTS; p++) {
        if (!offer[p]) continue;
        size_t n = queue[p].front();
        if (!((ready >> p) & 1)) {
          if (slots[n].at == now) report("port " + std::to_string(p) + " not ready in its scheduled cycle");
          continue;
        }
        Request req = slots[n].req;
        if (p == LANES) req = Request{UF_FIND, req.a, req.a, 0};
        Response rsp = accept(table, req, p < LANES);
        rsp.slot = n;
        wait[p].push_back(rsp);
        queue[p].pop_front();
        progress = true;
      }
      if (!end_cycle(wait, progress, quiet)) return false;
    }
    check_tail(tail);
    return true;
  }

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
    sweep_cycles = cycle - start;
  }

  // One decode: phases of lane requests, then finds from the lanes and the
  // peel port together
  struct Plan {
    std::vector<std::vector<Request>> phases;
    std::vector<Request>              lane_finds;
    std::vector<Request>              peel_finds;
    double                            idle = 0.0;
  };

  // Requests and cycles per phase, from its first offer to its last response
  struct Rate {
    uint64_t requests = 0;
    uint64_t cycles   = 0;
    uint64_t latency  = 0;
  };

  bool run_decode(Plan& plan, RootTable& table, uint64_t& requests, uint64_t& busy_cycles,
                  std::vector<Rate>* rates = nullptr) {
    dut_->decode_start = 1;
    tick();
    dut_->decode_start = 0;
    table.clear();
    last_end.clear();

    uint64_t start = cycle;
    for (size_t n = 0; n < plan.phases.size(); n++) {
      Rate rate;
      if (!drive(plan.phases[n], {}, table, plan.idle, rate)) return false;
      if (rates && n < rates->size()) {
        (*rates)[n].requests += rate.requests;
        (*rates)[n].cycles += rate.cycles;
        (*rates)[n].latency += rate.latency;
      }
      requests += plan.phases[n].size();
    }
    Rate rate;
    if (!drive(plan.lane_finds, plan.peel_finds, table, plan.idle, rate)) return false;
    if (rates && rates->size() > plan.phases.size()) {
      (*rates)[plan.phases.size()].requests += rate.requests;
      (*rates)[plan.phases.size()].cycles += rate.cycles;
      (*rates)[plan.phases.size()].latency += rate.latency;
    }
    busy_cycles += cycle - start;
    requests += plan.lane_finds.size() + plan.peel_finds.size();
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

    int generation = static_cast<int>(dut_->generation);
    if (last_generation_ == generation_limit() && generation == 0) wraps++;
    last_generation_ = generation;
    if (dut_->generation_held && dut_->init_done) held_cycles++;
  }

  void report(const std::string& text) {
    errors++;
    if (shown++ < 10) std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
  }

  void put_lane(int lane, const Request& req) {
    put_field(dut_->lane_op, lane, 2, req.op);
    put_field(dut_->lane_a_layer, lane, LAYER_W, req.a.layer);
    put_field(dut_->lane_a_row, lane, ROW_W, req.a.row);
    put_field(dut_->lane_a_k, lane, KIDX_W, req.a.k);
    put_field(dut_->lane_a_addr, lane, VERTEX_W, req.a.addr);
    put_field(dut_->lane_b_layer, lane, LAYER_W, req.b.layer);
    put_field(dut_->lane_b_row, lane, ROW_W, req.b.row);
    put_field(dut_->lane_b_k, lane, KIDX_W, req.b.k);
    put_field(dut_->lane_b_addr, lane, VERTEX_W, req.b.addr);
    put_field(dut_->lane_edge, lane, 3, req.edge);
    put_field(dut_->lane_pass, lane, PASS_W, request_pass(req));
    put_field(dut_->lane_hint_valid, lane, 1, req.hint_valid ? 1 : 0);
    put_field(dut_->lane_hint, lane, VERTEX_W, req.hint_valid ? req.hint : 0);
  }

  void put_peel(const Request& req) {
    dut_->peel_layer = req.a.layer;
    dut_->peel_row   = req.a.row;
    dut_->peel_k     = req.a.k;
    dut_->peel_addr  = req.a.addr;
  }

  int ready_bits() const { return (dut_->lane_ready & ((1 << LANES) - 1)) | (dut_->peel_ready ? 1 << LANES : 0); }

  // The path named by a request is measured before it takes effect
  Response accept(RootTable& table, const Request& req, bool lane = true) {
    int links = table.depth(req.a.addr);
    if (req.op == UF_UNION) links = std::max(links, table.depth(req.b.addr));
    figures.deepest = std::max(figures.deepest, links);
    uint64_t bound = progress_bound();
    Response rsp = table.apply(req.op, req.a, req.b, req.edge, request_pass(req), lane);
    rsp.pass  = lane ? request_pass(req) : -1;
    rsp.taken = cycle;
    rsp.bound = bound;
    rsp.hinted = lane && req.hint_valid && req.op != UF_DEFECT;
    rsp.hint   = rsp.hinted ? req.hint : -1;
    if (rsp.hinted && req.op == UF_FIND) {
      hinted.finds++;
      hinted.stale += req.hint != rsp.end ? 1 : 0;
      hinted.tagged += rsp.root_known ? 0 : 1;
    } else if (rsp.hinted) {
      hinted.links++;
    }
    note_end(req, rsp);
    return rsp;
  }

  // The vertex each response names, which cq_grow keeps as the next hint
  void note_end(const Request& req, const Response& rsp) {
    if (!rsp.member || rsp.pass < 0) return;
    if (req.op == UF_FIND && rsp.end >= 0) last_end[req.a.addr] = rsp.end;
    if (req.op == UF_UNION || req.op == UF_BOUNDARY) last_end[req.a.addr] = rsp.root.root;
    if (req.op == UF_UNION) last_end[req.b.addr] = rsp.root.root;
  }

  // A hint must lie in the tree of a when the request takes effect, and for
  // a find of pass s in the tree of a at the start of step s. Candidates are
  // the last end named for a, or on a stale draw any vertex of the path from
  // a to its root, the root itself included. A candidate that fails the
  // rule leaves the request unhinted.
  void give_hint(Request& req, RootTable& table) {
    std::uniform_real_distribution<double> uniform(0, 1);
    req.hint_valid = false;
    if (req.op == UF_DEFECT) return;
    int pass = request_pass(req);
    auto top_of = [&](int addr) { return req.op == UF_FIND ? table.start_root(addr, pass) : table.root_of(addr); };
    int top = top_of(req.a.addr);
    if (top < 0 || uniform(rng) >= hint_share) return;

    int hint = top;
    if (uniform(rng) < stale_share) {
      std::vector<int> path = table.path(req.a.addr, top);
      hint = path[rng() % path.size()];
    } else {
      auto known = last_end.find(req.a.addr);
      if (known != last_end.end()) hint = known->second;
    }
    if (top_of(hint) != top) return;
    req.hint_valid = true;
    req.hint       = hint;
  }

  void check_latency(const std::string& port, const Response& rsp) {
    uint64_t latency = cycle - rsp.taken;
    figures.latency = std::max(figures.latency, latency);
    if (latency > rsp.bound)
      report(port + " " + op_name(rsp.op) + " a=" + std::to_string(rsp.a.addr) + " answered after " +
             std::to_string(latency) + " cycles, bound " + std::to_string(rsp.bound));
  }

  // The peel port has no grow_active, which reads -1
  struct Seen {
    bool member, defect, parity, boundary, anchor_valid, joined;
    int  root, size, anchor_layer, anchor_row, anchor_k, anchor_addr, anchor_edge, lowest_layer, delta;
    int  low_defect, grow_active;
  };

  Seen lane_seen(int lane) const {
    return Seen{get_field(dut_->lane_member, lane, 1) != 0,
                get_field(dut_->lane_defect, lane, 1) != 0,
                get_field(dut_->lane_parity, lane, 1) != 0,
                get_field(dut_->lane_boundary, lane, 1) != 0,
                get_field(dut_->lane_anchor_valid, lane, 1) != 0,
                get_field(dut_->lane_joined, lane, 1) != 0,
                get_field(dut_->lane_root, lane, VERTEX_W),
                get_field(dut_->lane_size, lane, SIZE_W),
                get_field(dut_->lane_anchor_layer, lane, LAYER_W),
                get_field(dut_->lane_anchor_row, lane, ROW_W),
                get_field(dut_->lane_anchor_k, lane, KIDX_W),
                get_field(dut_->lane_anchor_addr, lane, VERTEX_W),
                get_field(dut_->lane_anchor_edge, lane, 3),
                get_field(dut_->lane_lowest_layer, lane, LAYER_W),
                signed3(get_field(dut_->lane_active_delta, lane, 3)),
                get_field(dut_->lane_low_defect, lane, LAYER_W),
                get_field(dut_->lane_grow_active, lane, 1)};
  }

  Seen peel_seen() const {
    return Seen{dut_->peel_member != 0,      dut_->peel_defect != 0,   dut_->peel_parity != 0,
                dut_->peel_boundary != 0,    dut_->peel_anchor_valid != 0, dut_->peel_joined != 0,
                static_cast<int>(dut_->peel_root),         static_cast<int>(dut_->peel_size),
                static_cast<int>(dut_->peel_anchor_layer), static_cast<int>(dut_->peel_anchor_row),
                static_cast<int>(dut_->peel_anchor_k),     static_cast<int>(dut_->peel_anchor_addr),
                static_cast<int>(dut_->peel_anchor_edge),  static_cast<int>(dut_->peel_lowest_layer),
                signed3(dut_->peel_active_delta),          static_cast<int>(dut_->peel_low_defect),
                -1};
  }

  static int signed3(int value) { return (value & 4) ? (value & 7) - 8 : (value & 7); }

  static const char* op_name(Op op) {
    static const char* names[] = {"FIND", "DEFECT", "UNION", "BOUNDARY"};
    return names[op];
  }

  void compare(const std::string& port, const Response& expect, const Seen& seen) {
    std::string diff;
    auto check = [&](const char* name, long want, long got) {
      if (want == got) return;
      diff += std::string(" ") + name + " " + std::to_string(want) + "/" + std::to_string(got);
      wrong_fields[name]++;
    };
    bool root_fields = false;
    switch (expect.op) {
      case UF_DEFECT:
        check("active_delta", expect.delta, seen.delta);
        break;
      case UF_FIND:
        check("member", expect.member, seen.member);
        if (!expect.member) break;
        check("defect", expect.hinted ? 0 : expect.defect, seen.defect);
        if (expect.grow_active >= 0 && seen.grow_active >= 0) check("grow_active", expect.grow_active, seen.grow_active);
        root_fields = expect.root_known;
        if (end_checked && !root_fields && expect.grow_active >= 0) check("end", expect.end, seen.root);
        break;
      case UF_UNION:
        check("member", expect.member, seen.member);
        check("joined", expect.joined, seen.joined);
        check("active_delta", expect.delta, seen.delta);
        root_fields = expect.member;
        break;
      case UF_BOUNDARY:
        check("member", expect.member, seen.member);
        check("active_delta", expect.delta, seen.delta);
        root_fields = expect.member;
        break;
    }
    if (root_fields) {
      const RootState& r = expect.root;
      if (expect.op != UF_FIND) check("defect", expect.hinted ? 0 : expect.defect, seen.defect);
      check("root", r.root, seen.root);
      check("size", r.size, seen.size);
      check("parity", r.parity, seen.parity);
      check("boundary", r.boundary, seen.boundary);
      check("lowest_layer", r.lowest_layer, seen.lowest_layer);
      check("low_defect", r.low_defect, seen.low_defect);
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
      std::snprintf(head, sizeof(head), "%s %s a=%d b=%d e=%d pass=%d hint=%d (want/got):", port.c_str(),
                    op_name(expect.op), expect.a.addr, expect.b.addr, expect.edge, expect.pass, expect.hint);
      report(head + diff);
    }
  }

  void retire(const std::string& port, std::deque<Response>& queue, const Seen& seen) {
    if (queue.empty()) {
      report(port + " response without request");
      return;
    }
    compare(port, queue.front(), seen);
    check_latency(port, queue.front());
    queue.pop_front();
  }

  // Each free lane takes the next lane request when it offers, lane 0 first.
  // Requests accepted in one cycle are applied to the reference in port
  // order, the peel port last, which is the order the unit must follow.
  bool drive(const std::vector<Request>& lane, const std::vector<Request>& peel, RootTable& table, double idle,
             Rate& rate) {
    size_t lane_next = 0, peel_next = 0;
    std::deque<Response> lane_wait[LANES], peel_wait;
    std::uniform_real_distribution<double> uniform(0, 1);
    uint64_t quiet = 0;
    uint64_t first = cycle;

    bool    lane_offer[LANES] = {};
    Request lane_req[LANES];
    bool    peel_offer = false;
    auto waiting = [&]() {
      for (const auto& queue : lane_wait)
        if (!queue.empty()) return true;
      return !peel_wait.empty();
    };
    auto offering = [&]() {
      for (bool offer : lane_offer)
        if (offer) return true;
      return peel_offer;
    };
    auto fence_open = [&]() {
      for (bool offer : lane_offer)
        if (offer) return false;
      for (const auto& queue : lane_wait)
        for (const Response& rsp : queue)
          if (rsp.op == UF_FIND) return false;
      return true;
    };

    while (lane_next < lane.size() || peel_next < peel.size() || offering() || waiting()) {
      // A decode cut short by reset leaves its requests and responses behind
      if (stop_cycle != 0 && cycle >= stop_cycle) {
        stopped          = true;
        dut_->lane_valid = 0;
        dut_->peel_valid = 0;
        return false;
      }

      // A stalled request stays offered until taken. New requests go only to
      // lanes above every stalled one, so acceptance keeps the list order.
      int held = -1;
      for (int l = 0; l < LANES; l++)
        if (lane_offer[l]) held = l;
      for (int l = held + 1; l < LANES; l++) {
        if (lane_next < lane.size() && lane[lane_next].fence && !fence_open()) break;
        if (lane_next < lane.size() && uniform(rng) >= idle) {
          lane_offer[l] = true;
          lane_req[l]   = lane[lane_next++];
          if (hints) give_hint(lane_req[l], table);
        }
      }
      peel_offer = peel_next < peel.size() && (peel_offer || uniform(rng) >= idle);

      uint64_t valid = 0;
      for (int l = 0; l < LANES; l++) {
        if (lane_offer[l]) {
          valid |= uint64_t{1} << l;
          put_lane(l, lane_req[l]);
        }
      }
      dut_->lane_valid = static_cast<uint8_t>(valid);
      dut_->peel_valid = peel_offer;
      if (peel_offer) put_peel(peel[peel_next]);
      settle();

      bool progress = false;
      for (int l = 0; l < LANES; l++) {
        if (!get_field(dut_->lane_rsp_valid, l, 1)) continue;
        if (lane_wait[l].empty()) report("lane " + std::to_string(l) + " response without request");
        else {
          compare("lane " + std::to_string(l), lane_wait[l].front(), lane_seen(l));
          check_latency("lane " + std::to_string(l), lane_wait[l].front());
          rate.latency += cycle - lane_wait[l].front().taken;
          lane_wait[l].pop_front();
        }
        progress = true;
      }
      if (dut_->peel_rsp_valid) {
        if (peel_wait.empty()) report("peel response without request");
        else {
          compare("peel", peel_wait.front(), peel_seen());
          check_latency("peel", peel_wait.front());
          rate.latency += cycle - peel_wait.front().taken;
          peel_wait.pop_front();
        }
        progress = true;
      }
      for (int l = 0; l < LANES; l++) {
        if (lane_offer[l] && get_field(dut_->lane_ready, l, 1)) {
          const Request& req = lane_req[l];
          lane_wait[l].push_back(accept(table, req));
          lane_offer[l] = false;
          progress = true;
          rate.requests++;
        }
      }
      if (peel_offer && dut_->peel_ready) {
        const Request& req = peel[peel_next++];
        peel_wait.push_back(accept(table, Request{UF_FIND, req.a, req.a, 0}, false));
        peel_offer = false;
        progress = true;
        rate.requests++;
      }
      size_t flight = peel_wait.size();
      for (const auto& queue : lane_wait) flight += queue.size();
      figures.flight = std::max(figures.flight, flight);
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
    if (rate.requests) rate.cycles = cycle - first;
    return true;
  }

  std::unique_ptr<Vuf_wrap> dut_;
  int                       last_generation_ = 0;
};

// -----------------------------------------------------------------------------
// Request plans
// -----------------------------------------------------------------------------
struct Markers {
  std::vector<Vertex> list;
};

// Random decode. A phased plan keeps the kinds apart as cq_grow does (load,
// unions and boundaries, finds). Otherwise unions, boundaries and finds mix
// after the load, and a single plan sends the load and the mix as one list.
enum Shape { SPLIT, SINGLE, PHASED };

Bench::Plan make_plan(std::mt19937_64& rng, int distance, int layers, double density, int find_share,
                      double idle, const Markers& markers, bool seed_markers, bool tiny, Shape shape) {
  bool phased = shape == PHASED;
  std::uniform_real_distribution<double> uniform(0, 1);
  int graph = static_cast<int>(rng() & 1);
  std::vector<Vertex> live = live_vertices(graph, distance, layers);
  Bench::Plan plan;
  plan.idle = idle;
  plan.phases.resize(phased ? 3 : 2);
  std::vector<Request>& load = plan.phases[0];
  std::vector<Request>& grow = plan.phases[1];
  std::vector<Request>& pass = plan.phases.back();

  std::vector<Vertex> members;
  std::map<int, bool> is_member;
  for (const Vertex& v : live) {
    if (uniform(rng) < density) {
      load.push_back(Request{UF_DEFECT, v, v, 0});
      members.push_back(v);
      is_member[v.addr] = true;
    }
  }
  if (seed_markers) {
    for (const Vertex& v : markers.list) {
      if (is_member.count(v.addr)) continue;
      load.push_back(Request{UF_DEFECT, v, v, 0});
      members.push_back(v);
      is_member[v.addr] = true;
    }
  }
  if (members.empty()) {
    const Vertex& v = live[rng() % live.size()];
    load.push_back(Request{UF_DEFECT, v, v, 0});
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
      pass.push_back(Request{UF_FIND, v, v, 0});
    } else if (roll < find_share + 15) {
      grow.push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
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
      grow.push_back(Request{UF_UNION, a, b, 0});
      if (!is_member.count(b.addr)) {
        members.push_back(b);
        is_member[b.addr] = true;
      }
    }
  }

  for (const Vertex& v : markers.list) pass.push_back(Request{UF_FIND, v, v, 0});
  if (shape == SINGLE) {
    load.insert(load.end(), grow.begin(), grow.end());
    plan.phases.pop_back();
  }

  int finds = tiny ? 2 : static_cast<int>(members.size()) + 4;
  for (int i = 0; i < finds; i++) {
    const Vertex& v = uniform(rng) < 0.8 ? members[rng() % members.size()] : live[rng() % live.size()];
    if (i % 5 == 4) plan.peel_finds.push_back(Request{UF_FIND, v, v, 0});
    else plan.lane_finds.push_back(Request{UF_FIND, v, v, 0});
  }
  return plan;
}

// -----------------------------------------------------------------------------
// Directed plans
// -----------------------------------------------------------------------------
// With no idle cycles the four lanes take four consecutive requests in one
// cycle, so every group of four below is offered together.
enum Directed { SAME_BANK, ONE_ROOT, UNIONS_ONE_ROOT, ROOT_CHANGES, PEEL_BESIDE };

Bench::Plan make_directed(std::mt19937_64& rng, Directed kind, int distance) {
  int layers = 2 * distance;
  std::vector<Vertex> live = live_vertices(static_cast<int>(rng() & 1), distance, layers);
  std::shuffle(live.begin(), live.end(), rng);
  Bench::Plan plan;
  plan.phases.resize(2);
  std::vector<Request>& load = plan.phases[0];
  std::vector<Request>& work = plan.phases[1];
  size_t used = 0;
  auto fresh = [&]() { return live[used++ % live.size()]; };

  switch (kind) {
    case SAME_BANK: {
      // defects bucketed by bank, then finds, unions and boundaries four at a
      // time on one bank
      std::vector<Vertex> bank[BANKS];
      for (int n = 0; n < static_cast<int>(live.size()) / 2; n++) {
        Vertex v = fresh();
        load.push_back(Request{UF_DEFECT, v, v, 0});
        bank[bank_of(v.addr)].push_back(v);
      }
      std::vector<Request> finds;
      for (int group = 0; group < 120; group++) {
        const std::vector<Vertex>& pick = bank[rng() % BANKS];
        if (pick.size() < 4) continue;
        int kind_roll = static_cast<int>(rng() % 3);
        for (int l = 0; l < 4; l++) {
          const Vertex& a = pick[rng() % pick.size()];
          if (kind_roll == 0) finds.push_back(Request{UF_FIND, a, a, 0});
          else if (kind_roll == 1) work.push_back(Request{UF_UNION, a, live[rng() % live.size()], 0});
          else work.push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
        }
      }
      plan.phases.push_back(finds);
      break;
    }

    case ONE_ROOT:
    case UNIONS_ONE_ROOT: {
      // one cluster grown from a chain of unions, then groups of four on it
      std::vector<Vertex> cluster;
      Vertex seed = fresh();
      load.push_back(Request{UF_DEFECT, seed, seed, 0});
      cluster.push_back(seed);
      for (int n = 0; n < 40; n++) {
        Vertex v = fresh();
        if (n % 3 == 0) load.push_back(Request{UF_DEFECT, v, v, 0});
        work.push_back(Request{UF_UNION, cluster[rng() % cluster.size()], v, 0});
        cluster.push_back(v);
      }
      std::vector<Request> groups;
      for (int group = 0; group < 100; group++) {
        for (int l = 0; l < 4; l++) {
          const Vertex& a = cluster[rng() % cluster.size()];
          if (kind == ONE_ROOT) {
            groups.push_back(Request{UF_FIND, a, a, 0});
          } else {
            // joins of new vertices and links of new singletons into one root
            Vertex b = fresh();
            if (l & 1) load.push_back(Request{UF_DEFECT, b, b, 0});
            groups.push_back(Request{UF_UNION, a, b, 0});
          }
        }
      }
      plan.phases.push_back(groups);
      break;
    }

    case ROOT_CHANGES: {
      // lane 0 links the root of x under a larger cluster, and lanes 1 to 3
      // use the root of x in the same cycle
      Vertex big = fresh();
      load.push_back(Request{UF_DEFECT, big, big, 0});
      for (int n = 0; n < 3; n++) {
        Vertex v = fresh();
        work.push_back(Request{UF_UNION, big, v, 0});
      }
      std::vector<Request> groups;
      for (int group = 0; group < 60; group++) {
        Vertex x = fresh(), z = fresh();
        load.push_back(Request{UF_DEFECT, x, x, 0});
        load.push_back(Request{UF_DEFECT, z, z, 0});
        groups.push_back(Request{UF_UNION, x, big, 0});
        groups.push_back(Request{UF_UNION, x, z, 0});
        groups.push_back(Request{UF_BOUNDARY, x, x, static_cast<int>(rng() % 6)});
        groups.push_back(Request{UF_FIND, z, z, 0});
      }
      plan.phases.push_back(groups);
      break;
    }

    case PEEL_BESIDE: {
      // peel finds while the lanes still send unions, boundaries and finds
      std::vector<Vertex> members;
      for (int n = 0; n < 60; n++) {
        Vertex v = fresh();
        load.push_back(Request{UF_DEFECT, v, v, 0});
        members.push_back(v);
      }
      for (int n = 0; n < 200; n++) {
        const Vertex& a = members[rng() % members.size()];
        int roll = static_cast<int>(rng() % 3);
        if (roll == 0) plan.lane_finds.push_back(Request{UF_UNION, a, live[rng() % live.size()], 0});
        else if (roll == 1) plan.lane_finds.push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
        else plan.lane_finds.push_back(Request{UF_FIND, a, a, 0});
        const Vertex& p = members[rng() % members.size()];
        plan.peel_finds.push_back(Request{UF_FIND, p, p, 0});
      }
      break;
    }
  }
  return plan;
}

// -----------------------------------------------------------------------------
// Plans after reset
// -----------------------------------------------------------------------------
// Finds on every word of the table, for the first decode after reset
Bench::Plan make_sweep_check(std::mt19937_64& rng) {
  std::vector<Vertex> every = live_vertices(0, MAX_DISTANCE, 2 * MAX_DISTANCE);
  std::shuffle(every.begin(), every.end(), rng);
  Bench::Plan plan;
  for (size_t n = 0; n < every.size(); n++) {
    const Vertex& v = every[n];
    if (n % 5 == 4) plan.peel_finds.push_back(Request{UF_FIND, v, v, 0});
    else plan.lane_finds.push_back(Request{UF_FIND, v, v, 0});
  }
  return plan;
}

std::vector<Vertex> touched(const Bench::Plan& plan) {
  std::map<int, Vertex> seen;
  auto add = [&seen](const std::vector<Request>& list) {
    for (const Request& req : list) {
      seen[req.a.addr] = req.a;
      if (req.op == UF_UNION) seen[req.b.addr] = req.b;
    }
  };
  for (const auto& phase : plan.phases) add(phase);
  add(plan.lane_finds);
  add(plan.peel_finds);
  std::vector<Vertex> list;
  for (const auto& entry : seen) list.push_back(entry.second);
  return list;
}

// Defects on a random half of the vertices of a cut decode, then finds on
// all of them. A word left over from the cut decode that points into the
// defect half is found as a member.
Bench::Plan make_after_cut(std::mt19937_64& rng, std::vector<Vertex> vertices) {
  std::shuffle(vertices.begin(), vertices.end(), rng);
  Bench::Plan plan;
  plan.phases.resize(1);
  for (size_t n = 0; n < vertices.size(); n++) {
    const Vertex& v = vertices[n];
    if (rng() & 1) plan.phases[0].push_back(Request{UF_DEFECT, v, v, 0});
    if (n % 5 == 4) plan.peel_finds.push_back(Request{UF_FIND, v, v, 0});
    else plan.lane_finds.push_back(Request{UF_FIND, v, v, 0});
  }
  return plan;
}

// -----------------------------------------------------------------------------
// Deep forests
// -----------------------------------------------------------------------------
// Every union of the build names two roots of equal size, so no walk of the
// build follows a link and no path is halved before the test walks it. A
// group of 2^height members ends as one tree of that height.
std::vector<Request> binomial_unions(const std::vector<std::vector<Vertex>>& trees, int height) {
  std::vector<Request> unions;
  std::vector<std::vector<Vertex>> roots = trees;
  for (int level = 0; level < height; level++) {
    size_t step = size_t{1} << level;
    for (auto& root : roots) {
      for (size_t i = 0; i + step < root.size(); i += 2 * step) {
        unions.push_back(Request{UF_UNION, root[i], root[i + step], 0});
        if (root[i + step].addr < root[i].addr) root[i] = root[i + step];
      }
    }
  }
  return unions;
}

// One binomial tree of 2^height random members of parity 0, with the member
// that lies deepest after its build, in the image of the reference table
struct DeepTree {
  std::vector<Request> defects;
  std::vector<Request> unions;
  RootTable            image;
  Vertex               deep;
};

DeepTree deep_tree(std::mt19937_64& rng, int height) {
  std::vector<Vertex> live = live_vertices(0, MAX_DISTANCE, 2 * MAX_DISTANCE);
  std::shuffle(live.begin(), live.end(), rng);
  std::vector<Vertex> tree(live.begin(), live.begin() + (1 << height));
  DeepTree result;
  for (const Vertex& v : tree) result.defects.push_back(Request{UF_DEFECT, v, v, 0});
  result.unions = binomial_unions({tree}, height);
  for (const Request& req : result.defects) result.image.apply(req.op, req.a, req.b, 0);
  for (const Request& req : result.unions) result.image.apply(req.op, req.a, req.b, 0);
  result.deep = tree[0];
  for (const Vertex& v : tree)
    if (result.image.depth(v.addr) > result.image.depth(result.deep.addr)) result.deep = v;
  return result;
}

struct Forest {
  std::vector<std::vector<Vertex>> trees;
  std::vector<Vertex>              members;
  std::vector<Vertex>              spare;
  std::vector<Request>             defects;
  std::vector<Request>             unions;
  std::map<int, int>               tree_of;
};

Forest plant(std::mt19937_64& rng, int trees, int height) {
  std::vector<Vertex> live = live_vertices(static_cast<int>(rng() & 1), MAX_DISTANCE, 2 * MAX_DISTANCE);
  std::shuffle(live.begin(), live.end(), rng);
  Forest forest;
  size_t size = size_t{1} << height;
  size_t used = 0;
  for (int t = 0; t < trees; t++) {
    forest.trees.emplace_back(live.begin() + used, live.begin() + used + size);
    used += size;
    for (const Vertex& v : forest.trees.back()) {
      forest.defects.push_back(Request{UF_DEFECT, v, v, 0});
      forest.members.push_back(v);
      forest.tree_of[v.addr] = t;
    }
  }
  forest.unions = binomial_unions(forest.trees, height);
  forest.spare.assign(live.begin() + used, live.end());
  return forest;
}

bool grow(Bench& bench, RootTable& table, const Forest& forest) {
  return bench.send(forest.defects, table) && bench.send(forest.unions, table);
}

// Ties are shuffled, so equally deep vertices of all trees interleave
std::vector<Vertex> deepest_first(std::mt19937_64& rng, RootTable& table, std::vector<Vertex> list) {
  std::shuffle(list.begin(), list.end(), rng);
  std::stable_sort(list.begin(), list.end(),
                   [&table](const Vertex& x, const Vertex& y) { return table.depth(x.addr) > table.depth(y.addr); });
  return list;
}

// Round robin over the ports first to last - 1
void deal(const std::vector<Request>& list, int first, int last, Bench::Ports& ports) {
  for (size_t n = 0; n < list.size(); n++) ports[first + n % (last - first)].push_back(list[n]);
}

std::vector<Request> finds_of(const std::vector<Vertex>& list) {
  std::vector<Request> finds;
  for (const Vertex& v : list) finds.push_back(Request{UF_FIND, v, v, 0});
  return finds;
}

// Finds on every vertex, shuffled over all five ports
Bench::Ports readback(std::mt19937_64& rng, std::vector<Vertex> list) {
  std::shuffle(list.begin(), list.end(), rng);
  Bench::Ports ports;
  deal(finds_of(list), 0, PORTS, ports);
  return ports;
}

std::vector<Vertex> joined(const std::vector<Vertex>& x, const std::vector<Vertex>& y) {
  std::vector<Vertex> list = x;
  list.insert(list.end(), y.begin(), y.end());
  return list;
}

// Cycles through a list, deepest first
struct Cursor {
  const std::vector<Vertex>& list;
  size_t                     next = 0;
  const Vertex& take() { return list[next++ % list.size()]; }
};

// -----------------------------------------------------------------------------
// Bursts
// -----------------------------------------------------------------------------
// Finds on the deepest members from every port in every cycle. Non-members
// are spread through the list.
Bench::Ports pool_finds(std::mt19937_64& rng, RootTable& table, const Forest& forest, int spare) {
  std::vector<Vertex> list = deepest_first(rng, table, forest.members);
  for (int n = 0; n < spare; n++)
    list.insert(list.begin() + static_cast<long>(rng() % list.size()), forest.spare[rng() % forest.spare.size()]);
  Bench::Ports ports;
  deal(finds_of(list), 0, PORTS, ports);
  return ports;
}

// Unions of two deep members, of other trees or of the same tree, mixed with
// boundaries and finds on the lanes and deep finds on the peel port
Bench::Ports pool_unions(std::mt19937_64& rng, RootTable& table, const Forest& forest, int per_port) {
  std::vector<Vertex> deep = deepest_first(rng, table, forest.members);
  Cursor cursor{deep};
  Bench::Ports ports;
  for (int n = 0; n < per_port; n++) {
    for (int l = 0; l < LANES; l++) {
      const Vertex& a = cursor.take();
      int roll = static_cast<int>(rng() % 100);
      if (roll < 50) {
        ports[l].push_back(Request{UF_UNION, a, cursor.take(), 0});
      } else if (roll < 65) {
        const std::vector<Vertex>& tree = forest.trees[forest.tree_of.at(a.addr)];
        ports[l].push_back(Request{UF_UNION, a, tree[rng() % tree.size()], 0});
      } else if (roll < 75) {
        ports[l].push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
      } else {
        ports[l].push_back(Request{UF_FIND, a, a, 0});
      }
    }
    const Vertex& v = cursor.take();
    ports[LANES].push_back(Request{UF_FIND, v, v, 0});
  }
  return ports;
}

// Unions on one tall cluster from all lanes. Operand b is a singleton defect,
// a non-member that joins (or has joined already) or a member of the cluster.
// The peel port finds members of the cluster meanwhile.
Bench::Ports union_storm(std::mt19937_64& rng, RootTable& table, const Forest& forest,
                         const std::vector<Vertex>& singles, const std::vector<Vertex>& outside, int per_port) {
  std::vector<Vertex> deep = deepest_first(rng, table, forest.members);
  Cursor cursor{deep};
  const Vertex& root = deep.back();
  std::vector<Vertex> everyone = joined(joined(deep, singles), outside);
  Bench::Ports ports;
  for (int n = 0; n < per_port; n++) {
    for (int l = 0; l < LANES; l++) {
      const Vertex& a = cursor.take();
      int roll = static_cast<int>(rng() % 100);
      if (roll < 30) ports[l].push_back(Request{UF_UNION, a, singles[rng() % singles.size()], 0});
      else if (roll < 55) ports[l].push_back(Request{UF_UNION, a, outside[rng() % outside.size()], 0});
      else if (roll < 75) ports[l].push_back(Request{UF_UNION, a, deep[rng() % deep.size()], 0});
      else if (roll < 85) ports[l].push_back(Request{UF_UNION, singles[rng() % singles.size()], a, 0});
      else if (roll < 95) ports[l].push_back(Request{UF_UNION, a, root, 0});
      else ports[l].push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
    }
    const Vertex& v = n % 2 ? cursor.take() : everyone[rng() % everyone.size()];
    ports[LANES].push_back(Request{UF_FIND, v, v, 0});
  }
  return ports;
}

// Groups of five, one request per port, around a non-member j. The lanes of
// a deep member a walk long while j is read at once, so the join of j is
// still in flight when the finds and the other unions naming j are taken.
Bench::Ports joins_in_flight(std::mt19937_64& rng, RootTable& table, const Forest& forest) {
  std::vector<Vertex> deep = deepest_first(rng, table, forest.members);
  Cursor cursor{deep};
  std::vector<Vertex> fresh = forest.spare;
  std::shuffle(fresh.begin(), fresh.end(), rng);
  Bench::Ports ports;
  auto group = [&ports](Request r0, Request r1, Request r2, Request r3, const Vertex& peel) {
    ports[0].push_back(r0);
    ports[1].push_back(r1);
    ports[2].push_back(r2);
    ports[3].push_back(r3);
    ports[LANES].push_back(Request{UF_FIND, peel, peel, 0});
  };
  auto find = [](const Vertex& v) { return Request{UF_FIND, v, v, 0}; };
  auto link = [](const Vertex& a, const Vertex& b) { return Request{UF_UNION, a, b, 0}; };

  for (size_t n = 0; n + 2 <= fresh.size() && n < 600; n += 2) {
    const Vertex& j = fresh[n];
    const Vertex& x = fresh[n + 1];
    switch ((n / 2) % 5) {
      case 0:
        group(find(j), link(cursor.take(), j), find(j), link(cursor.take(), j), j);
        break;
      case 1:
        group(link(cursor.take(), j), link(cursor.take(), j), link(cursor.take(), j), link(cursor.take(), j), j);
        break;
      case 2:
        // j names operand a right behind its own join, and x joins through j
        group(link(cursor.take(), j), link(j, x), find(x), link(cursor.take(), x), j);
        break;
      case 3:
        group(find(j), find(j), find(j), link(cursor.take(), j), j);
        break;
      case 4:
        // j and x join different trees, then a union names both
        group(link(cursor.take(), j), link(cursor.take(), x), link(j, x), find(x), x);
        break;
    }
  }
  return ports;
}

// One kind per lane, rotated by the decode count, on a forest with reserved
// defect vertices. Operand b never names a reserved vertex, so a defect
// always finds its vertex a non-member. Operand a of a union or boundary is
// a forest member, because the ports do not keep the list order.
Bench::Ports mixed_kinds(std::mt19937_64& rng, RootTable& table, const Forest& forest,
                         const std::vector<Vertex>& reserved, const std::vector<Vertex>& outside, int rotation,
                         int per_port) {
  static const Op kinds[4] = {UF_DEFECT, UF_FIND, UF_UNION, UF_BOUNDARY};
  std::vector<Vertex> deep = deepest_first(rng, table, forest.members);
  Cursor cursor{deep};
  auto any = [&]() -> const Vertex& {
    int roll = static_cast<int>(rng() % 3);
    if (roll == 0) return cursor.take();
    if (roll == 1) return reserved[rng() % reserved.size()];
    return outside[rng() % outside.size()];
  };
  Bench::Ports ports;
  size_t defects = 0;
  for (int n = 0; n < per_port; n++) {
    for (int l = 0; l < LANES; l++) {
      Op kind = kinds[(l + rotation) % 4];
      if (kind == UF_DEFECT && defects < reserved.size()) {
        const Vertex& v = reserved[defects++];
        ports[l].push_back(Request{UF_DEFECT, v, v, 0});
      } else if (kind == UF_FIND) {
        const Vertex& v = any();
        ports[l].push_back(Request{UF_FIND, v, v, 0});
      } else if (kind == UF_UNION) {
        const Vertex& a = cursor.take();
        const Vertex& b = rng() % 2 ? cursor.take() : outside[rng() % outside.size()];
        ports[l].push_back(Request{UF_UNION, a, b, 0});
      } else if (kind == UF_BOUNDARY) {
        const Vertex& a = cursor.take();
        ports[l].push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6)});
      }
    }
    const Vertex& v = any();
    ports[LANES].push_back(Request{UF_FIND, v, v, 0});
  }
  return ports;
}

// -----------------------------------------------------------------------------
// Pass-ordered traffic
// -----------------------------------------------------------------------------
// Requests follow the planned engine schedule. The finds of pass s mix with
// the unions and boundary requests of step s. Pass s+1 starts behind a fence
// once every find of pass s has answered, while the unions of step s may
// still commit. Finds also name vertices that joined in their own step and
// vertices that are no members.
struct PassPlan {
  std::vector<Request> load;
  std::vector<Request> steps;
  std::vector<Request> peel;
};

PassPlan make_pass_plan(std::mt19937_64& rng, int distance, int layers, double density, int passes,
                        bool peel_beside) {
  std::uniform_real_distribution<double> uniform(0, 1);
  std::vector<Vertex> live = live_vertices(static_cast<int>(rng() & 1), distance, layers);
  std::map<int, size_t> index;
  for (size_t n = 0; n < live.size(); n++) index[live[n].addr] = n;
  size_t slice = live.size() / static_cast<size_t>(layers);

  PassPlan plan;
  std::vector<Vertex> members;
  std::map<int, bool> is_member;
  auto add = [&](const Vertex& v) {
    if (is_member.count(v.addr)) return;
    members.push_back(v);
    is_member[v.addr] = true;
  };
  for (const Vertex& v : live) {
    if (uniform(rng) >= density) continue;
    plan.load.push_back(Request{UF_DEFECT, v, v, 0, 0});
    add(v);
  }
  if (members.empty()) {
    Vertex v = live[rng() % live.size()];
    plan.load.push_back(Request{UF_DEFECT, v, v, 0, 0});
    add(v);
  }

  auto near = [&](const Vertex& a) {
    size_t n = index[a.addr];
    int pick = static_cast<int>(rng() % 4);
    if (pick == 0 && n + slice < live.size()) return live[n + slice];
    if (pick == 1 && n >= slice) return live[n - slice];
    if (pick == 2 && n + 1 < live.size()) return live[n + 1];
    return live[rng() % live.size()];
  };

  for (int pass = 1; pass <= passes; pass++) {
    std::vector<Vertex> joined_now;
    size_t first = plan.steps.size();
    int finds = 1 + static_cast<int>(rng() % 16);
    int links = static_cast<int>(rng() % 10);

    // finds and links of the step in random order
    while (finds + links > 0) {
      if (static_cast<int>(rng() % static_cast<uint64_t>(finds + links)) >= links) {
        finds--;
        int roll = static_cast<int>(rng() % 10);
        Vertex v = live[rng() % live.size()];
        if (roll < 7) v = members[rng() % members.size()];
        else if (roll < 8 && !joined_now.empty()) v = joined_now[rng() % joined_now.size()];
        plan.steps.push_back(Request{UF_FIND, v, v, 0, pass});
        continue;
      }
      links--;
      Vertex a = members[rng() % members.size()];
      if (rng() % 100 < 15) {
        plan.steps.push_back(Request{UF_BOUNDARY, a, a, static_cast<int>(rng() % 6), pass});
        continue;
      }
      Vertex b = rng() % 3 == 0 ? members[rng() % members.size()] : near(a);
      if (b.addr == a.addr) continue;
      plan.steps.push_back(Request{UF_UNION, a, b, 0, pass});
      if (!is_member.count(b.addr)) joined_now.push_back(b);
      add(b);
    }
    if (first < plan.steps.size()) plan.steps[first].fence = true;
  }

  // the state after the last step
  size_t last = plan.steps.size();
  for (size_t n = 0; n < members.size() / 4 + 1; n++) {
    const Vertex& v = members[rng() % members.size()];
    plan.steps.push_back(Request{UF_FIND, v, v, 0, passes + 1});
  }
  plan.steps[last].fence = true;
  if (peel_beside) {
    for (size_t n = 0; n < plan.steps.size() / 5 + 1; n++) {
      const Vertex& v = rng() % 4 ? members[rng() % members.size()] : live[rng() % live.size()];
      plan.peel.push_back(Request{UF_FIND, v, v, 0});
    }
  }
  return plan;
}

// Small clusters of one or two defects, some with a joined vertex and some
// with the boundary flag, built in pass 1
struct Clusters {
  std::vector<std::vector<Vertex>> list;
  std::vector<Request>             defects;
  std::vector<Request>             links;
};

Clusters make_clusters(std::mt19937_64& rng, std::vector<Vertex>& live, size_t count) {
  Clusters clusters;
  for (size_t n = 0; n < count; n++) {
    std::vector<Vertex> cluster = {live.back()};
    live.pop_back();
    clusters.defects.push_back(Request{UF_DEFECT, cluster[0], cluster[0], 0, 0});
    if (rng() & 1) {
      cluster.push_back(live.back());
      live.pop_back();
      clusters.defects.push_back(Request{UF_DEFECT, cluster.back(), cluster.back(), 0, 0});
      clusters.links.push_back(Request{UF_UNION, cluster[0], cluster.back(), 0, 1});
    }
    if (rng() % 10 < 3) {
      cluster.push_back(live.back());
      live.pop_back();
      clusters.links.push_back(Request{UF_UNION, cluster[0], cluster.back(), 0, 1});
    }
    if (rng() % 10 < 2)
      clusters.links.push_back(Request{UF_BOUNDARY, cluster[0], cluster[0], static_cast<int>(rng() % 6), 1});
    clusters.list.push_back(cluster);
  }
  return clusters;
}

// -----------------------------------------------------------------------------
// Hinted growth finds
// -----------------------------------------------------------------------------
// Random clusters of one to four parts. Each part grows from a defect by
// joins and links of other defects, and the parts are then linked, so the
// roots of all but one part stay in the cluster as stale hints.
struct HintForest {
  std::vector<std::vector<Vertex>> clusters;
  std::vector<Request>             defects;
  std::vector<Request>             unions;
  std::vector<Vertex>              outside;
};

HintForest make_hint_forest(std::mt19937_64& rng, int count) {
  std::vector<Vertex> live = live_vertices(static_cast<int>(rng() & 1), MAX_DISTANCE, 2 * MAX_DISTANCE);
  std::shuffle(live.begin(), live.end(), rng);
  HintForest forest;
  size_t used = 0;
  std::vector<Request> merges;
  for (int c = 0; c < count; c++) {
    std::vector<Vertex> cluster;
    int parts = 1 + static_cast<int>(rng() % 4);
    for (int part = 0; part < parts; part++) {
      size_t size = 1 + rng() % 8;
      if (used + size + 64 > live.size()) break;
      std::vector<Vertex> members(live.begin() + static_cast<long>(used),
                                  live.begin() + static_cast<long>(used + size));
      used += size;
      forest.defects.push_back(Request{UF_DEFECT, members[0], members[0], 0});
      for (size_t n = 1; n < size; n++) {
        if (rng() % 10 < 3) forest.defects.push_back(Request{UF_DEFECT, members[n], members[n], 0});
        forest.unions.push_back(Request{UF_UNION, members[rng() % n], members[n], 0});
      }
      if (!cluster.empty()) merges.push_back(Request{UF_UNION, members[rng() % size], cluster[rng() % cluster.size()], 0});
      cluster.insert(cluster.end(), members.begin(), members.end());
    }
    if (!cluster.empty()) forest.clusters.push_back(cluster);
  }
  forest.unions.insert(forest.unions.end(), merges.begin(), merges.end());
  forest.outside.assign(live.begin() + static_cast<long>(used), live.end());
  return forest;
}

// Growth finds on random members of random clusters, hinted at the root or,
// on a stale draw, at an older root that has been linked since (any member
// of a cluster with no such root)
Request hinted_find(std::mt19937_64& rng, RootTable& table, const HintForest& forest, double stale_share) {
  std::uniform_real_distribution<double> uniform(0, 1);
  const std::vector<Vertex>& cluster = forest.clusters[rng() % forest.clusters.size()];
  const Vertex& a = cluster[rng() % cluster.size()];
  int root = table.root_of(a.addr);
  Request req{UF_FIND, a, a, 0};
  req.hint_valid = true;
  req.hint       = root;
  if (uniform(rng) >= stale_share) return req;

  std::vector<int> older;
  for (const Vertex& v : cluster)
    if (v.addr != root && table.parent(v.addr) != v.addr) {
      bool parent_of_some = false;
      for (const Vertex& w : cluster) parent_of_some = parent_of_some || (w.addr != v.addr && table.parent(w.addr) == v.addr);
      if (parent_of_some) older.push_back(v.addr);
    }
  req.hint = older.empty() ? cluster[rng() % cluster.size()].addr : older[rng() % older.size()];
  return req;
}

// Four lane lists of hinted finds. A union share mixes hinted unions of two
// members or of a member and an outside vertex, and boundary requests, into
// the lanes.
Bench::Ports hinted_stream(std::mt19937_64& rng, RootTable& table, const HintForest& forest, int per_lane,
                           double stale_share, int union_percent, bool peel) {
  Bench::Ports ports;
  for (int n = 0; n < per_lane; n++) {
    for (int l = 0; l < LANES; l++) {
      Request req = hinted_find(rng, table, forest, stale_share);
      int roll = static_cast<int>(rng() % 100);
      if (roll < union_percent) {
        const std::vector<Vertex>& other = forest.clusters[rng() % forest.clusters.size()];
        Vertex b = rng() % 2 ? other[rng() % other.size()] : forest.outside[rng() % forest.outside.size()];
        req.op = (roll % 5 == 4) ? UF_BOUNDARY : UF_UNION;
        req.b  = req.op == UF_UNION ? b : req.a;
        req.edge = req.op == UF_UNION ? 0 : static_cast<int>(rng() % 6);
        if (req.b.addr == req.a.addr && req.op == UF_UNION) req.op = UF_FIND;
      }
      ports[l].push_back(req);
    }
    if (!peel) continue;
    const std::vector<Vertex>& cluster = forest.clusters[rng() % forest.clusters.size()];
    const Vertex& v = cluster[rng() % cluster.size()];
    ports[LANES].push_back(Request{UF_FIND, v, v, 0});
  }
  return ports;
}

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();

  // A failed assertion fails the test that was running and the run goes on
  context->errorLimit(1 << 20);
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  bench.reset();
  std::printf("  reset sweep: init_done %llu cycles after reset\n",
              static_cast<unsigned long long>(bench.sweep_cycles));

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
  // +test=NAME runs the tests whose names start with NAME
  const char* filter_arg = context->commandArgsPlusMatch("test=");
  std::string filter = filter_arg[0] ? std::string(filter_arg).substr(6) : "";
  auto wanted = [&](const std::string& name) { return name.compare(0, filter.size(), filter) == 0; };

  // +fail_fast stops at the first failed test, for the mutant run
  const bool fail_fast = std::string(context->commandArgsPlusMatch("fail_fast")) == "+fail_fast";

  // +known=FILE names the list of known failures. A test of this bench is
  // listed there as unit_uf/NAME, and its failure is counted apart.
  std::set<std::string> known;
  const char* known_arg = context->commandArgsPlusMatch("known=");
  if (known_arg[0]) {
    std::ifstream list(std::string(known_arg).substr(7));
    if (!list) std::printf("  known failure list %s not readable\n", known_arg + 7);
    for (std::string line; std::getline(list, line);) {
      std::istringstream words(line);
      std::string name;
      if (!(words >> name) || name[0] == '#' || name.compare(0, 8, "unit_uf/") != 0) continue;
      known.insert(name.substr(8));
    }
  }
  int assertions_before = 0;
  auto finish = [&](const std::string& name, bool pass) {
    int assertions = context->errorCount() - assertions_before;
    assertions_before = context->errorCount();
    if (assertions) std::printf("  %s: %d assertion failures\n", name.c_str(), assertions);
    if (!bench.wrong_fields.empty()) {
      std::string text;
      for (const auto& entry : bench.wrong_fields) text += " " + entry.first + " " + std::to_string(entry.second);
      std::printf("  %s: wrong response fields (count)%s\n", name.c_str(), text.c_str());
      bench.wrong_fields.clear();
    }
    bench.shown = 0;
    pass = pass && assertions == 0;
    const Bench::Figures& seen = bench.figures;
    std::printf("  %s: largest latency %llu cycles, bound %llu at %d links, up to %zu requests in flight",
                name.c_str(), static_cast<unsigned long long>(seen.latency),
                static_cast<unsigned long long>(bench.progress_bound()), seen.deepest, seen.flight);
    if (seen.offers)
      std::printf(", ready low in %llu of %llu offer cycles", static_cast<unsigned long long>(seen.stalls),
                  static_cast<unsigned long long>(seen.offers));
    std::printf("\n%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
    if (known.count(name)) std::printf("  %s: listed as a known failure%s\n", name.c_str(), pass ? " but passed" : "");
    outcomes.push_back(Outcome{name, pass});
    bench.figures = Bench::Figures();
    if (!pass && fail_fast) {
      std::printf("%zu passed, 1 failed\n", outcomes.size() - 1);
      std::exit(1);
    }
  };
  auto run = [&](const std::string& name, int decodes, int distance, double idle, bool tag_wrap, Shape shape) {
    bool rate = shape != SPLIT;
    if (!wanted(name)) return;
    int errors_before = bench.errors;
    uint64_t wraps_before = bench.wraps, held_before = bench.held_cycles;
    uint64_t requests = 0, busy = 0;
    std::vector<Bench::Rate> phases(4);
    bool alive = true;
    int done = 0;
    for (int n = 0; n < decodes && alive; n++) {
      int layers = 1 + static_cast<int>(bench.rng() % (2 * distance));
      double density = tag_wrap ? 0.05 : (bench.rng() % 8 == 0 ? 0.6 : 0.04 + 0.1 * (bench.rng() % 3));
      if (distance == 17 && !rate) density *= 0.5;
      int find_share = rate ? 20 : 40;
      Bench::Plan plan = make_plan(bench.rng, distance, tag_wrap ? 2 : layers, density, find_share, idle,
                                   tag_wrap ? markers : none, tag_wrap && n == 0, tag_wrap, shape);
      alive = bench.run_decode(plan, table, requests, busy, shape == PHASED ? &phases : nullptr);
      done++;
    }
    bool pass = alive && bench.errors == errors_before && requests > 0 && done == decodes;

    // Every decode advances the generation once, so a run of n periods of
    // the tag wraps it at least n - 1 times
    if (tag_wrap) {
      int      period = bench.generation_limit() + 1;
      uint64_t wraps  = bench.wraps - wraps_before;
      std::printf("  %s: %d decodes, %llu wraps of a tag of %d values, %llu cycles held for the scrubber\n",
                  name.c_str(), done, static_cast<unsigned long long>(wraps), period,
                  static_cast<unsigned long long>(bench.held_cycles - held_before));
      pass = pass && wraps >= static_cast<uint64_t>(decodes / period - 1);
    }
    if (rate) {
      std::printf("  %s: %llu requests in %llu cycles, %.3f requests per cycle\n", name.c_str(),
                  static_cast<unsigned long long>(requests), static_cast<unsigned long long>(busy),
                  busy ? static_cast<double>(requests) / static_cast<double>(busy) : 0.0);
    }
    if (shape == PHASED) {
      static const char* kinds[] = {"load", "unions", "finds", "finds_peel"};
      for (int k = 0; k < 4; k++)
        std::printf("  %s_%s: %llu requests in %llu cycles, %.3f requests per cycle, latency %.1f cycles\n",
                    name.c_str(), kinds[k], static_cast<unsigned long long>(phases[k].requests),
                    static_cast<unsigned long long>(phases[k].cycles),
                    phases[k].cycles ? static_cast<double>(phases[k].requests) / phases[k].cycles : 0.0,
                    phases[k].requests ? static_cast<double>(phases[k].latency) / phases[k].requests : 0.0);
    }
    finish(name, pass);
  };
  auto directed = [&](const std::string& name, Directed kind, int decodes, int distance) {
    if (!wanted(name)) return;
    int errors_before = bench.errors;
    uint64_t requests = 0, busy = 0;
    bool alive = true;
    for (int n = 0; n < decodes && alive; n++) {
      Bench::Plan plan = make_directed(bench.rng, kind, distance);
      alive = bench.run_decode(plan, table, requests, busy);
    }
    finish(name, alive && bench.errors == errors_before && requests > 0);
  };

  // Empty table after reset
  //
  // Must run before any other decode, because it relies on the random
  // initial contents of the RAMs. Words whose tag matches the first
  // generation are found as members unless the reset sweep cleared them.
  if (wanted("uf_empty_after_reset")) {
    int errors_before = bench.errors;
    uint64_t requests = 0, busy = 0;
    Bench::Plan plan = make_sweep_check(bench.rng);
    bool alive = bench.run_decode(plan, table, requests, busy);
    finish("uf_empty_after_reset", alive && bench.errors == errors_before && requests > 0);
  }

  // Reset inside a decode
  //
  // Each trial cuts the first decode after reset at a random cycle, resets
  // again and decodes the same vertices afresh. Both decodes carry the same
  // generation tag, so any write of the cut decode that lands after the
  // second reset shows up in the second decode.
  if (wanted("uf_reset_mid_decode")) {
    int errors_before = bench.errors;
    uint64_t requests = 0, busy = 0;
    bool alive = true;
    int cut = 0;
    for (int trial = 0; trial < 300 && alive; trial++) {
      bench.reset();
      Bench::Plan first = make_plan(bench.rng, 5, 10, 0.3, 40, 0.0, none, false, false, SINGLE);
      bench.stop_cycle = bench.cycle + 10 + bench.rng() % 300;
      bench.stopped    = false;
      alive            = bench.run_decode(first, table, requests, busy) || bench.stopped;
      cut += bench.stopped ? 1 : 0;
      bench.stop_cycle = 0;
      if (!alive) break;

      bench.reset();
      Bench::Plan second = make_after_cut(bench.rng, touched(first));
      alive = bench.run_decode(second, table, requests, busy);
    }
    std::printf("  uf_reset_mid_decode: %d of 300 decodes cut by reset\n", cut);
    bench.reset();
    finish("uf_reset_mid_decode", alive && bench.errors == errors_before && cut > 0);
  }

  // Lone finds on an idle table
  //
  // A root answers in 7 cycles and every link adds 4. The trees of two to
  // four links are binomial, so their build names roots only and halves no
  // path before the find walks it.
  if (wanted("uf_find_latency")) {
    int errors_before = bench.errors;
    uint64_t requests = 0, busy = 0;
    std::vector<Bench::Rate> phases(5);
    Vertex root = make_vertex(0, 3, 4, 2), child = make_vertex(0, 4, 4, 2);
    Bench::Plan plan;
    plan.phases = {{Request{UF_DEFECT, root, root, 0}},
                   {Request{UF_UNION, root, child, 0}},
                   {Request{UF_FIND, root, root, 0}},
                   {Request{UF_FIND, child, child, 0}}};
    bool alive = bench.run_decode(plan, table, requests, busy, &phases);
    std::vector<uint64_t> seen = {phases[2].latency, phases[3].latency};

    for (int links = 2; links <= 4 && alive; links++) {
      DeepTree built = deep_tree(bench.rng, links);
      const std::vector<Request>& defects = built.defects;
      const std::vector<Request>& unions = built.unions;
      RootTable& scratch = built.image;
      const Vertex deep = built.deep;

      std::vector<Bench::Rate> rates(4);
      Bench::Plan chain;
      chain.phases = {defects, unions, {Request{UF_FIND, deep, deep, 0}}};
      alive = bench.run_decode(chain, table, requests, busy, &rates);
      seen.push_back(scratch.depth(deep.addr) == links ? rates[2].latency : 0);
    }

    bool exact = alive;
    std::string text;
    for (size_t links = 0; links < seen.size(); links++) {
      uint64_t want = 7 + 4 * links;
      exact = exact && seen[links] == want;
      text += " " + std::to_string(links) + " links " + std::to_string(seen[links]) + "/" + std::to_string(want);
    }
    std::printf("  uf_find_latency: cycles seen/documented%s\n", text.c_str());
    finish("uf_find_latency", exact && bench.errors == errors_before);
  }
  directed("uf_same_bank", SAME_BANK, 20, 17);
  directed("uf_finds_one_root", ONE_ROOT, 20, 9);
  directed("uf_unions_one_root", UNIONS_ONE_ROOT, 20, 17);
  directed("uf_root_changes", ROOT_CHANGES, 20, 17);
  directed("uf_peel_beside_lanes", PEEL_BESIDE, 20, 9);
  run("uf_random_d3", 300, 3, 0.25, false, SPLIT);
  run("uf_random_d5", 200, 5, 0.25, false, SPLIT);
  run("uf_random_d17", 30, 17, 0.25, false, SPLIT);
  run("uf_busy_d5", 100, 5, 0.0, false, SPLIT);

  // The decode count follows the tag width, so the tag wraps 64 times
  run("uf_tag_wrap", 65 * (bench.generation_limit() + 1), 3, 0.0, true, SPLIT);
  run("uf_rate_d3", 50, 3, 0.0, false, SINGLE);
  run("uf_rate_d5", 50, 5, 0.0, false, SINGLE);
  run("uf_rate_d17", 10, 17, 0.0, false, SINGLE);
  run("uf_phases_d3", 50, 3, 0.0, false, PHASED);
  run("uf_phases_d5", 50, 5, 0.0, false, PHASED);
  run("uf_phases_d17", 10, 17, 0.0, false, PHASED);

  // ---------------------------------------------------------------------------
  // Walker load
  // ---------------------------------------------------------------------------
  // The bursts below offer on every port in every cycle unless a test adds
  // idle cycles
  auto scenario = [&](const std::string& name, int decodes, const std::function<bool(int)>& body) {
    if (!wanted(name)) return;
    int errors_before = bench.errors;
    bool alive = true;
    for (int n = 0; n < decodes && alive; n++) alive = body(n);
    finish(name, alive && bench.errors == errors_before);
  };

  // Deep finds from all five ports, then every vertex read back
  scenario("uf_pool_finds", 3, [&](int) {
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 8, 9);
    return grow(bench, table, forest) &&
           bench.burst(pool_finds(bench.rng, table, forest, 200), table, 0.0) &&
           bench.burst(readback(bench.rng, joined(forest.members, forest.spare)), table, 0.0);
  });

  // Unions of two deep operands hold two walks each
  scenario("uf_pool_unions", 2, [&](int) {
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 16, 8);
    return grow(bench, table, forest) &&
           bench.burst(pool_unions(bench.rng, table, forest, 600), table, 0.0) &&
           bench.burst(readback(bench.rng, joined(forest.members, forest.spare)), table, 0.0);
  });

  // One cluster of 512 under unions from all lanes
  scenario("uf_union_storm", 2, [&](int) {
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 1, 9);
    std::vector<Vertex> singles(forest.spare.begin(), forest.spare.begin() + 300);
    std::vector<Vertex> outside(forest.spare.begin() + 300, forest.spare.begin() + 600);
    for (const Vertex& v : singles) forest.defects.push_back(Request{UF_DEFECT, v, v, 0});
    return grow(bench, table, forest) &&
           bench.burst(union_storm(bench.rng, table, forest, singles, outside, 300), table, 0.0) &&
           bench.burst(readback(bench.rng, joined(forest.members, forest.spare)), table, 0.0);
  });

  // Joins of one non-member named by several requests in flight
  scenario("uf_joins_in_flight", 2, [&](int) {
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 16, 5);
    return grow(bench, table, forest) &&
           bench.burst(joins_in_flight(bench.rng, table, forest), table, 0.0) &&
           bench.burst(readback(bench.rng, joined(forest.members, forest.spare)), table, 0.0);
  });

  // Unions and boundaries whose operand a is a non-member answer member low
  // and change nothing, beside ordinary requests
  scenario("uf_operand_a_non_member", 1, [&](int) {
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 4, 4);
    if (!grow(bench, table, forest)) return false;
    Bench::Ports ports;
    for (int n = 0; n < 8; n++) {
      const Vertex& outside = forest.spare[2 * n];
      const Vertex& other   = forest.spare[2 * n + 1];
      const Vertex& member  = forest.members[bench.rng() % forest.members.size()];
      ports[0].push_back(Request{UF_UNION, outside, member, 0});
      ports[1].push_back(Request{UF_BOUNDARY, outside, outside, static_cast<int>(bench.rng() % 6)});
      ports[2].push_back(Request{UF_UNION, outside, other, 0});
      ports[3].push_back(Request{UF_FIND, other, other, 0});
      ports[LANES].push_back(Request{UF_FIND, member, member, 0});
    }
    return bench.burst(ports, table, 0.0) &&
           bench.burst(readback(bench.rng, joined(forest.members, forest.spare)), table, 0.0);
  });

  // Defect, find, union and boundary on different lanes in one cycle, with
  // idle cycles on every port
  scenario("uf_mixed_kinds", 4, [&](int n) {
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 32, 6);
    std::vector<Vertex> reserved(forest.spare.begin(), forest.spare.begin() + 600);
    std::vector<Vertex> outside(forest.spare.begin() + 600, forest.spare.end());
    return grow(bench, table, forest) &&
           bench.burst(mixed_kinds(bench.rng, table, forest, reserved, outside, n, 300), table, 0.3) &&
           bench.burst(readback(bench.rng, joined(forest.members, forest.spare)), table, 0.0);
  });

  // Decodes back to back. decode_start follows the last response of the
  // previous decode at once, and every port offers in the next cycle, with
  // finds on the previous members among new defects.
  {
    std::vector<Vertex> previous;
    scenario("uf_decode_bursts", 6, [&](int decode) {
      bench.start_decode(table);
      std::vector<Vertex> live = live_vertices(0, MAX_DISTANCE, 2 * MAX_DISTANCE);
      std::shuffle(live.begin(), live.end(), bench.rng);
      std::vector<std::vector<Vertex>> trees = {{live.begin(), live.begin() + 128},
                                                {live.begin() + 128, live.begin() + 256}};
      std::vector<Vertex> members = joined(trees[0], trees[1]);

      Bench::Ports first;
      for (const Vertex& v : members) first[0].push_back(Request{UF_DEFECT, v, v, 0});
      std::vector<Vertex> checked = joined(previous, members);
      std::shuffle(checked.begin(), checked.end(), bench.rng);
      deal(finds_of(checked), 1, PORTS, first);
      if (!bench.burst(first, table, 0.0)) return false;
      if (!bench.send(binomial_unions(trees, 7), table)) return false;

      // deep finds and joins of outside vertices, and no tail before the next start
      Bench::Ports pressure;
      std::vector<Vertex> deep = deepest_first(bench.rng, table, members);
      deal(finds_of(deep), 0, PORTS, pressure);
      for (int n = 0; n < 64; n++) pressure[2].push_back(Request{UF_UNION, deep[n], live[256 + n], 0});
      previous = joined(members, std::vector<Vertex>(live.begin() + 256, live.begin() + 320));
      return bench.burst(pressure, table, 0.0, decode == 5 ? 16 : 0);
    });
  }

  // Reset while deep walks are in flight, then a decode whose requests start
  // in the cycle after decode_start, which comes in the first cycle of
  // init_done. Vertices of the cut decode must read as non-members.
  int cut_bursts = 0;
  scenario("uf_reset_burst", 12, [&](int trial) {
    bench.reset();
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 8, 7);
    if (!grow(bench, table, forest)) return false;
    bench.stop_cycle = bench.cycle + 20 + bench.rng() % 400;
    bench.stopped    = false;
    bool alive = bench.burst(pool_unions(bench.rng, table, forest, 200), table, 0.0) || bench.stopped;
    bench.stop_cycle = 0;
    cut_bursts += bench.stopped ? 1 : 0;
    if (trial == 11) std::printf("  uf_reset_burst: %d of 12 bursts cut by reset\n", cut_bursts);
    if (!alive) return false;

    bench.reset();
    bench.start_decode(table);
    Bench::Ports after;
    std::vector<Vertex> checked = forest.members;
    std::shuffle(checked.begin(), checked.end(), bench.rng);
    std::vector<Vertex> defects(checked.begin(), checked.begin() + checked.size() / 2);
    for (const Vertex& v : defects) after[0].push_back(Request{UF_DEFECT, v, v, 0});
    deal(finds_of(checked), 1, PORTS, after);
    return bench.burst(after, table, 0.0);
  });

  // Walk at acceptance
  //
  // A deep find on lane 0 with finds on non-members beside it, then a deep
  // find on another tree on lane 1 in the next cycle. The second find has a
  // free walker and nothing older waiting, so it starts in the cycle after
  // its acceptance and answers within the idle-table latency of the deeper
  // walk, plus one cycle for every read lost to the older walk on a shared
  // bank. Its commit group follows that of the first find, which was
  // accepted a cycle earlier, so the group costs nothing.
  //
  // Decodes 8 to 15 repeat it on trees tagged by step 2, which adds a defect
  // to the root of the first tree and links the second tree under it in
  // every other decode. Finds of pass 2 stop at the roots the step started
  // from and finds of pass 3 read past them, in the same bound. These
  // decodes draw from a generator of their own, so the tests after this
  // one see the same random requests as before.
  std::mt19937_64 tagged_rng(0x7a66);
  scenario("uf_walk_at_acceptance", 16, [&](int decode) {
    bool tagged = decode >= 8;
    if (tagged) std::swap(bench.rng, tagged_rng);
    bench.start_decode(table);
    Forest forest = plant(bench.rng, 2, 8);
    const Vertex& extra = forest.spare[2 * PORTS];
    const Vertex& outside = forest.spare[2 * PORTS + 1];
    if (tagged) forest.defects.push_back(Request{UF_DEFECT, extra, extra, 0, 0});
    bool built = grow(bench, table, forest);
    std::vector<Vertex> first  = deepest_first(bench.rng, table, forest.trees[0]);
    std::vector<Vertex> second = deepest_first(bench.rng, table, forest.trees[1]);
    int pass = 2;
    if (tagged && built) {
      int root_first  = table.root_of(first[0].addr);
      int root_second = table.root_of(second[0].addr);
      Vertex top_first = first.back(), top_second = second.back();
      for (const Vertex& v : forest.members) {
        if (v.addr == root_first) top_first = v;
        if (v.addr == root_second) top_second = v;
      }
      std::vector<Request> step = {Request{UF_UNION, top_first, extra, 0, 2}};
      if (decode % 2) step.push_back(Request{UF_UNION, top_second, top_first, 0, 2});
      else step.push_back(Request{UF_UNION, top_second, outside, 0, 2});
      built = bench.send(step, table);
      pass = 2 + (decode / 2) % 2;
    }
    if (tagged) std::swap(bench.rng, tagged_rng);
    if (!built) return false;

    Bench::Ports ports;
    for (int p = 0; p < PORTS; p++) {
      const Vertex& early = p == 0 ? first[0] : forest.spare[p];
      const Vertex& late  = p == 1 ? second[0] : forest.spare[PORTS + p];
      ports[p] = {Request{UF_FIND, early, early, 0, pass}, Request{UF_FIND, late, late, 0, pass}};
    }
    bench.figures = Bench::Figures();

    if (tagged) std::swap(bench.rng, tagged_rng);
    bool sent = bench.burst(ports, table, 0.0);
    if (tagged) std::swap(bench.rng, tagged_rng);
    if (!sent) return false;

    uint64_t links = static_cast<uint64_t>(bench.figures.deepest);
    uint64_t bound = 7 + 4 * links + (links + 1);
    if (bench.figures.latency <= bound) return true;
    std::printf("  uf_walk_at_acceptance: latency %llu cycles at %llu links, bound %llu\n",
                static_cast<unsigned long long>(bench.figures.latency), static_cast<unsigned long long>(links),
                static_cast<unsigned long long>(bound));
    return false;
  });

  // Cursor at the tail
  //
  // A lead batch is accepted in one cycle, and a probe of 1 to 5 root finds
  // follows 2 to 9 cycles later, when every side of the lead has its walker.
  // Across the gaps the probe is accepted with the lead still walking, beside
  // a commit of the lead at the head, and on an empty table. The lead is 1 to
  // 5 root finds, 1 to 5 defects or one union of two roots on two banks.
  //
  // The probe finds read their own banks on free walkers and answer in 7
  // cycles, except the fifth. Its entry shares the hand-off port of the first
  // and its walk ends in the same cycle, so it waits one cycle more.
  {
    int cases = 0, wrong = 0;
    scenario("uf_cursor_at_tail", 2, [&](int decode) {
      bench.start_decode(table);
      std::vector<Vertex> live = live_vertices(static_cast<int>(bench.rng() & 1), MAX_DISTANCE, 2 * MAX_DISTANCE);
      std::shuffle(live.begin(), live.end(), bench.rng);

      // roots by bank, half of them with a second member
      std::array<std::vector<Vertex>, BANKS> roots;
      std::vector<Vertex> spare;
      for (const Vertex& v : live) {
        std::vector<Vertex>& list = roots[bank_of(v.addr)];
        if (list.size() < 24) list.push_back(v);
        else spare.push_back(v);
      }
      std::vector<Request> defects, joins;
      for (const auto& list : roots) {
        for (size_t n = 0; n < list.size(); n++) {
          defects.push_back(Request{UF_DEFECT, list[n], list[n], 0});
          if (n % 2 != 0) continue;
          joins.push_back(Request{UF_UNION, list[n], spare.back(), 0});
          spare.pop_back();
        }
      }
      if (!bench.send(defects, table) || !bench.send(joins, table)) return false;

      std::vector<int> bank_order(BANKS);
      for (int b = 0; b < BANKS; b++) bank_order[b] = b;
      auto some_ports = [&](int count) {
        std::vector<int> ports = {0, 1, 2, 3, LANES};
        std::shuffle(ports.begin(), ports.end(), bench.rng);
        ports.resize(static_cast<size_t>(count));
        std::sort(ports.begin(), ports.end());
        return ports;
      };
      auto some_root = [&](int bank, const std::vector<int>& avoid) {
        std::vector<Vertex> list;
        for (const Vertex& v : roots[bank])
          if (table.root_of(v.addr) == v.addr && std::find(avoid.begin(), avoid.end(), v.addr) == avoid.end())
            list.push_back(v);
        return list.empty() ? Vertex{-1, 0, 0, -1} : list[bench.rng() % list.size()];
      };

      static const char* lead_names[] = {"finds", "defects", "union"};
      for (int kind = 0; kind < 3; kind++) {
        for (int lead = 1; lead <= (kind == 2 ? 1 : 5); lead++) {
          for (int probe = 1; probe <= 5; probe++) {
            for (int gap = 2; gap <= 9; gap++) {
              std::vector<Bench::Slot> slots;
              std::vector<int> avoid;

              // lead batch
              std::shuffle(bank_order.begin(), bank_order.end(), bench.rng);
              std::vector<int> ports = some_ports(lead);
              for (int i = 0; i < lead; i++) {
                if (kind == 0) {
                  Vertex v = some_root(bank_order[i], avoid);
                  slots.push_back(Bench::Slot{0, ports[i], Request{UF_FIND, v, v, 0}});
                } else if (kind == 1) {
                  Vertex v = spare.back();
                  spare.pop_back();
                  slots.push_back(Bench::Slot{0, ports[i], Request{UF_DEFECT, v, v, 0}});
                } else {
                  Vertex a = some_root(bank_order[0], avoid), b = some_root(bank_order[1], avoid);
                  avoid = {a.addr, b.addr};
                  slots.push_back(Bench::Slot{0, ports[i] % LANES, Request{UF_UNION, a, b, 0}});
                }
              }

              // probe batch, one bank each
              size_t first = slots.size();
              std::shuffle(bank_order.begin(), bank_order.end(), bench.rng);
              ports = some_ports(probe);
              for (int i = 0; i < probe; i++) {
                Vertex v = some_root(bank_order[i], avoid);
                slots.push_back(Bench::Slot{static_cast<uint64_t>(gap), ports[i], Request{UF_FIND, v, v, 0}});
              }
              for (const Bench::Slot& slot : slots)
                if (slot.req.a.addr < 0 || slot.req.b.addr < 0) {
                  std::printf("  uf_cursor_at_tail: no root left for a case\n");
                  return false;
                }

              std::vector<uint64_t> latency;
              if (!bench.timed(slots, table, latency, 4)) return false;
              cases++;
              for (size_t n = first; n < slots.size(); n++) {
                uint64_t want = n - first < 4 ? 7 : 8;
                if (latency[n] == want) continue;
                if (wrong++ < 10)
                  std::printf("  uf_cursor_at_tail: lead %d %s, probe %d, gap %d: probe find %zu on port %d "
                              "answered in %llu cycles, %llu documented\n",
                              lead, lead_names[kind], probe, gap, n - first, slots[n].port,
                              static_cast<unsigned long long>(latency[n]), static_cast<unsigned long long>(want));
              }
            }
          }
        }
      }
      if (decode == 1 || wrong)
        std::printf("  uf_cursor_at_tail: %d cases, %d probe finds off their documented latency\n", cases, wrong);
      return wrong == 0;
    });
  }

  // Find beside a union commit
  //
  // Two binomial trees of 1 to 8 members lie wholly in one bank, so the union
  // of their roots commits a pair of words on one bank. A find on either root
  // or on a member below one follows the union after 1 to 12 cycles. One of
  // the gaps puts the first read of the find in the cycle in which the bank
  // writes the first word of the pair, and the next one in the cycle of the
  // second word. Every decode runs from a seed of its own.
  {
    std::map<uint64_t, int> union_latency;
    scenario("uf_find_beside_commit", 24, [&](int decode) {
      std::mt19937_64 rng(static_cast<uint64_t>(decode) + 1);
      bench.start_decode(table);
      std::vector<Vertex> live = live_vertices(static_cast<int>(rng() & 1), MAX_DISTANCE, 2 * MAX_DISTANCE);
      std::shuffle(live.begin(), live.end(), rng);
      std::array<std::vector<Vertex>, BANKS> bank;
      for (const Vertex& v : live) bank[bank_of(v.addr)].push_back(v);

      std::vector<std::array<std::vector<Vertex>, 2>> pairs;
      std::array<size_t, BANKS> used{};
      std::vector<std::vector<Vertex>> trees;
      size_t turn = rng();
      for (size_t n = 0; n < 48; n++) {
        size_t b = (turn + n) % BANKS;
        std::array<std::vector<Vertex>, 2> pair;
        for (auto& tree : pair) {
          size_t size = size_t{1} << (rng() % 4);
          tree.assign(bank[b].begin() + static_cast<long>(used[b]),
                      bank[b].begin() + static_cast<long>(used[b] + size));
          used[b] += size;
          trees.push_back(tree);
        }
        pairs.push_back(pair);
      }
      std::vector<Request> defects;
      for (const auto& tree : trees)
        for (const Vertex& v : tree) defects.push_back(Request{UF_DEFECT, v, v, 0});
      if (!bench.send(defects, table) || !bench.send(binomial_unions(trees, 3), table)) return false;

      for (size_t n = 0; n < pairs.size(); n++) {
        uint64_t gap = 1 + n % 12;
        int      target = static_cast<int>(n / 12);
        std::array<Vertex, 2> top;
        for (int side = 0; side < 2; side++)
          for (const Vertex& v : pairs[n][side])
            if (table.root_of(v.addr) == v.addr) top[side] = v;

        const std::vector<Vertex>& tree = pairs[n][target & 1];
        Vertex found = top[target & 1];
        if (target >= 2 && tree.size() > 1)
          while (found.addr == top[target & 1].addr) found = tree[rng() % tree.size()];

        if (rng() & 1) std::swap(top[0], top[1]);
        std::vector<Bench::Slot> slots = {
            Bench::Slot{0, static_cast<int>(rng() % LANES), Request{UF_UNION, top[0], top[1], 0}},
            Bench::Slot{gap, static_cast<int>(rng() % PORTS), Request{UF_FIND, found, found, 0}}};
        std::vector<uint64_t> latency;
        if (!bench.timed(slots, table, latency, 4)) return false;
        union_latency[latency[0]]++;
      }
      if (decode == 23) {
        std::string text;
        for (const auto& entry : union_latency)
          text += " " + std::to_string(entry.first) + " (" + std::to_string(entry.second) + ")";
        std::printf("  uf_find_beside_commit: unions answered in cycles (count)%s\n", text.c_str());
      }
      return true;
    });
  }

  // ---------------------------------------------------------------------------
  // Pass tags
  // ---------------------------------------------------------------------------
  // Union behind a find
  //
  // A union of pass s merges two small clusters A and B, and a second request
  // of pass s on the merged root (a union with a third cluster or a boundary
  // request) follows it in the next cycle. A find of a root or member of A or
  // B is accepted 0 to 9 cycles after the first union, so the union commits
  // before, beside or after the acceptance of the find. A find of pass s must
  // report the activity its cluster had before the union, and a find of pass
  // s+1 the activity after both requests. The union response is taken as its
  // commit plus one cycle, and every offset of 1 to 3 cycles from the find
  // acceptance to that commit must occur for both passes.
  {
    std::map<int, std::array<int, 2>> offsets;
    scenario("uf_union_behind_find", 6, [&](int decode) {
      bench.start_decode(table);
      std::vector<Vertex> live = live_vertices(static_cast<int>(bench.rng() & 1), MAX_DISTANCE, 2 * MAX_DISTANCE);
      std::shuffle(live.begin(), live.end(), bench.rng);
      const int cases = 48;
      Clusters clusters = make_clusters(bench.rng, live, 3 * cases);
      if (!bench.send(clusters.defects, table) || !bench.send(clusters.links, table)) return false;

      for (int n = 0; n < cases; n++) {
        int step = 2 + n;
        bool next = (n / 10) % 2 == 1;
        uint64_t gap = next ? 2 + n % 8 : n % 10;
        const std::vector<Vertex>& a = clusters.list[3 * n];
        const std::vector<Vertex>& b = clusters.list[3 * n + 1];
        const std::vector<Vertex>& c = clusters.list[3 * n + 2];
        std::vector<Vertex> both = joined(a, b);

        std::vector<int> ports = {0, 1, 2, 3};
        std::shuffle(ports.begin(), ports.end(), bench.rng);
        std::vector<int> others = {ports[2], ports[3], LANES};
        int find_port = others[bench.rng() % 3];

        Vertex x = both[bench.rng() % both.size()];
        if (bench.rng() & 1) {
          int root = table.root_of(x.addr);
          for (const Vertex& v : both)
            if (v.addr == root) x = v;
        }
        Request second = Request{UF_BOUNDARY, both[0], both[0], static_cast<int>(bench.rng() % 6), step};
        if (bench.rng() % 10 < 6) second = Request{UF_UNION, both[bench.rng() % both.size()], c[0], 0, step};
        std::vector<Bench::Slot> slots = {
            Bench::Slot{0, ports[0], Request{UF_UNION, a[bench.rng() % a.size()], b[bench.rng() % b.size()], 0, step}},
            Bench::Slot{1, ports[1], second},
            Bench::Slot{gap, find_port, Request{UF_FIND, x, x, 0, next ? step + 1 : step}}};
        std::vector<uint64_t> latency;
        if (!bench.timed(slots, table, latency, 4)) return false;
        int offset = static_cast<int>(latency[0]) - 1 - static_cast<int>(gap);
        if (find_port < LANES) offsets[offset][next ? 1 : 0]++;
      }
      if (decode < 5) return true;

      std::string text;
      bool covered = true;
      for (int offset = 1; offset <= 3; offset++) {
        covered = covered && offsets[offset][0] > 0 && offsets[offset][1] > 0;
        text += " " + std::to_string(offset) + " (" + std::to_string(offsets[offset][0]) + ", " +
                std::to_string(offsets[offset][1]) + ")";
      }
      std::printf("  uf_union_behind_find: lane finds by cycles from acceptance to union commit (pass s, s+1)%s\n",
                  text.c_str());
      return covered;
    });
  }

  // Find after a link
  //
  // A union of pass s names a deep member of tree Q, so its walk is long, and
  // the root r of a small or large tree A. One to three cycles later a find
  // of pass s on r or on a member one link below it is accepted, and its walk
  // ends at r while the union still walks. Finds of pass s on the root of Q
  // and on another member of A come in the same cycle, and finds of pass s+1
  // on r and on the root of Q follow once they have answered. The union links
  // r under the root of Q when Q is larger and the root of Q under r
  // otherwise. A is active in half the cases and inactive in the other half,
  // by an even count of defects or by its boundary flag, and Q is either at
  // random.
  //
  // With hinted set, the finds on r and on the other member of A are hinted
  // at r and the find on the root of Q at that root, in both passes, so the
  // finds of pass s+1 read past a hint that the union has linked. The union
  // stays unhinted to keep its walk long.
  auto find_after_link = [&](const std::string& name, bool hinted) {
    std::map<int, int> kinds;
    int early = 0, total = 0;
    bench.end_checked = hinted;
    auto hint_at = [hinted](Request req, const Vertex& hint) {
      req.hint_valid = hinted;
      req.hint       = hint.addr;
      return req;
    };
    scenario(name, 4, [&](int decode) {
      bench.start_decode(table);
      std::vector<Vertex> live = live_vertices(static_cast<int>(bench.rng() & 1), MAX_DISTANCE, 2 * MAX_DISTANCE);
      std::shuffle(live.begin(), live.end(), bench.rng);
      const int cases = 40;

      // trees of every case, A first
      struct Case {
        std::vector<Vertex> small, large;
        int                 under   = 0;
        bool                active  = false;
      };
      std::vector<Case> list;
      std::vector<Request> defects, links;
      auto take = [&](size_t count) {
        std::vector<Vertex> tree(live.end() - static_cast<long>(count), live.end());
        live.resize(live.size() - count);
        return tree;
      };
      auto build = [&](std::vector<Vertex>& tree, int height, bool active) {
        for (const Vertex& v : tree) defects.push_back(Request{UF_DEFECT, v, v, 0, 0});
        std::vector<Request> unions = binomial_unions({tree}, height);
        links.insert(links.end(), unions.begin(), unions.end());
        Vertex top = tree[0];
        for (const Request& req : unions) top = req.a.addr < req.b.addr ? req.a : req.b;
        bool odd = active || (bench.rng() & 1);
        if (odd != (tree.size() % 2 == 1)) {
          Vertex extra = take(1)[0];
          defects.push_back(Request{UF_DEFECT, extra, extra, 0, 0});
          links.push_back(Request{UF_UNION, top, extra, 0, 1});
          tree.push_back(extra);
        }
        if (!active && odd) links.push_back(Request{UF_BOUNDARY, top, top, static_cast<int>(bench.rng() % 6), 1});
      };
      for (int n = 0; n < cases; n++) {
        Case item;
        item.under  = n % 2;
        item.active = (n / 2) % 2 == 1;
        int height_a = item.under == 0 ? static_cast<int>(bench.rng() % 3) : 6;
        int height_q = item.under == 0 ? 5 + static_cast<int>(bench.rng() % 2) : 3 + static_cast<int>(bench.rng() % 2);
        item.small = take(size_t{1} << height_a);
        item.large = take(size_t{1} << height_q);
        build(item.small, height_a, item.active);
        build(item.large, height_q, bench.rng() & 1);
        list.push_back(item);
      }
      if (!bench.send(defects, table) || !bench.send(links, table)) return false;

      for (int n = 0; n < cases; n++) {
        const Case& item = list[n];
        int step = 2 + n;
        auto root_of = [&](const std::vector<Vertex>& tree) {
          int root = table.root_of(tree[0].addr);
          for (const Vertex& v : tree)
            if (v.addr == root) return v;
          return tree[0];
        };
        Vertex r = root_of(item.small), top = root_of(item.large);
        std::vector<Vertex> deep = deepest_first(bench.rng, table, item.large);
        std::vector<Vertex> near;
        for (const Vertex& v : item.small)
          if (table.depth(v.addr) <= 1) near.push_back(v);
        Vertex x = bench.rng() & 1 ? r : near[bench.rng() % near.size()];
        Vertex y = item.small[bench.rng() % item.small.size()];

        Request link = Request{UF_UNION, deep[0], near[bench.rng() % near.size()], 0, step};
        if (bench.rng() & 1) std::swap(link.a, link.b);
        uint64_t gap = 1 + bench.rng() % 3;
        std::vector<int> lanes = {0, 1, 2, 3};
        std::shuffle(lanes.begin(), lanes.end(), bench.rng);
        std::vector<Bench::Slot> slots = {
            Bench::Slot{0, lanes[0], link},
            Bench::Slot{gap, lanes[1], hint_at(Request{UF_FIND, x, x, 0, step}, r)},
            Bench::Slot{gap, lanes[2], hint_at(Request{UF_FIND, top, top, 0, step}, top)},
            Bench::Slot{gap, lanes[3], hint_at(Request{UF_FIND, y, y, 0, step}, r)}};
        uint64_t walk_end = gap + 5 + 4 * static_cast<uint64_t>(hinted ? 0 : table.depth(x.addr));
        std::vector<uint64_t> latency, after;
        if (!bench.timed(slots, table, latency, 4)) return false;

        std::vector<Bench::Slot> next = {Bench::Slot{0, lanes[1], hint_at(Request{UF_FIND, x, x, 0, step + 1}, r)},
                                         Bench::Slot{0, lanes[2], hint_at(Request{UF_FIND, top, top, 0, step + 1}, top)}};
        if (!bench.timed(next, table, after, 4)) return false;
        kinds[2 * item.under + (item.active ? 1 : 0)]++;
        early += latency[0] - 1 > walk_end ? 1 : 0;
        total++;
      }
      if (decode < 3) return true;

      std::printf("  %s: %d cases, %d with the find walk ended before the union commit, "
                  "r under Q active %d inactive %d, Q under r active %d inactive %d\n",
                  name.c_str(), total, early, kinds[1], kinds[0], kinds[3], kinds[2]);
      return early == total && kinds.size() == 4;
    });
    bench.end_checked = false;
  };
  find_after_link("uf_find_after_link", false);

  // Random pass-ordered decodes, through the lane list in order with peel
  // finds beside it. A run fails unless some growth find reported an
  // activity other than that of its root and some ended at a tagged child.
  auto passes_run = [&](const std::string& name, int decodes, const std::vector<int>& distances, double idle,
                        int most, bool hinted) {
    if (!wanted(name)) return;
    int errors_before = bench.errors;
    table.start_differs = 0;
    table.tagged_child  = 0;
    bench.hints       = hinted;
    bench.end_checked = hinted;
    bench.hinted      = Bench::HintFigures();
    uint64_t requests = 0, busy = 0;
    bool alive = true;
    for (int n = 0; n < decodes && alive; n++) {
      int distance = distances[bench.rng() % distances.size()];
      int layers = 1 + static_cast<int>(bench.rng() % (2 * distance));
      double density = 0.04 + 0.1 * static_cast<double>(bench.rng() % 3);
      int passes = n == 0 ? most : 1 + static_cast<int>(bench.rng() % static_cast<uint64_t>(most));
      PassPlan plan = make_pass_plan(bench.rng, distance, layers, density, passes, true);
      bench.start_decode(table);
      alive = bench.send(plan.load, table);
      uint64_t start = bench.cycle;
      alive = alive && bench.stream(plan.steps, plan.peel, table, idle);
      busy += bench.cycle - start;
      requests += plan.steps.size() + plan.peel.size();
    }
    std::printf("  %s: %llu step requests in %llu cycles, %llu growth finds off their root activity, "
                "%llu at a tagged child\n",
                name.c_str(), static_cast<unsigned long long>(requests), static_cast<unsigned long long>(busy),
                static_cast<unsigned long long>(table.start_differs),
                static_cast<unsigned long long>(table.tagged_child));
    bool covered = table.start_differs > 0 && table.tagged_child > 0;
    if (hinted) {
      const Bench::HintFigures& seen = bench.hinted;
      std::printf("  %s: %llu hinted finds, %llu of them stale and %llu at a tagged child, "
                  "%llu hinted unions and boundary requests\n",
                  name.c_str(), static_cast<unsigned long long>(seen.finds),
                  static_cast<unsigned long long>(seen.stale), static_cast<unsigned long long>(seen.tagged),
                  static_cast<unsigned long long>(seen.links));
      covered = covered && seen.finds > 0 && seen.stale > 0 && seen.tagged > 0 && seen.links > 0;
    }
    bench.hints       = false;
    bench.end_checked = false;
    finish(name, alive && bench.errors == errors_before && covered);
  };
  passes_run("uf_serial_passes", 150, {3, 5, 9}, 0.25, 24, false);
  passes_run("uf_passes_full_rate", 30, {17}, 0.0, 64, false);

  // ---------------------------------------------------------------------------
  // Root hints
  // ---------------------------------------------------------------------------
  // Lone hinted finds
  //
  // A find on the deepest vertex of a binomial tree of 4 links is hinted at
  // the vertex of its path j links below the root, for j from 0 to 4, each
  // in a decode of its own. It answers in 7 + 4*j cycles on an idle table.
  if (wanted("uf_hint_latency")) {
    int errors_before = bench.errors;
    uint64_t requests = 0, busy = 0;
    bool alive = true;
    bench.end_checked = true;
    std::string text;
    bool exact = true;
    const int height = 4;
    for (int below = 0; below <= height && alive; below++) {
      DeepTree built = deep_tree(bench.rng, height);
      const std::vector<Request>& defects = built.defects;
      const std::vector<Request>& unions = built.unions;
      RootTable& scratch = built.image;
      const Vertex deep = built.deep;
      std::vector<int> path = scratch.path(deep.addr, scratch.root_of(deep.addr));

      Request find{UF_FIND, deep, deep, 0};
      find.hint_valid = true;
      find.hint       = path[path.size() - 1 - static_cast<size_t>(below)];
      std::vector<Bench::Rate> rates(4);
      Bench::Plan plan;
      plan.phases = {defects, unions, {find}};
      alive = bench.run_decode(plan, table, requests, busy, &rates);
      uint64_t want = 7 + 4 * static_cast<uint64_t>(below);
      uint64_t seen = path.size() == static_cast<size_t>(height + 1) ? rates[2].latency : 0;
      exact = exact && seen == want;
      text += " " + std::to_string(below) + " links " + std::to_string(seen) + "/" + std::to_string(want);
    }
    bench.end_checked = false;
    std::printf("  uf_hint_latency: cycles seen/documented by links from the hint%s\n", text.c_str());
    finish("uf_hint_latency", alive && exact && bench.errors == errors_before);
  }

  // Hinted find rate
  //
  // Forests of random clusters at d = 17, then every lane offers hinted
  // growth finds in every cycle, optionally with the peel port offering
  // finds, with a share of unions and boundary requests, or with more stale
  // hints. The rate counts the lane finds from the first offer to the last
  // response. Only the plain run has a floor. The requests come from a
  // generator of the test, so the rate does not depend on the tests run
  // before it.
  struct HintRun {
    double   stale    = 0.15;
    int      unions   = 0;
    bool     peel     = false;
    double   floor    = 0.0;
  };
  auto hint_rate = [&](const std::string& name, int decodes, const HintRun& setup) {
    uint64_t finds = 0, links = 0, peel = 0, cycles = 0;
    std::mt19937_64 rng(0x4817);
    scenario(name, decodes, [&](int decode) {
      bench.start_decode(table);
      HintForest forest = make_hint_forest(rng, 240);
      if (!bench.send(forest.defects, table) || !bench.send(forest.unions, table)) return false;
      Bench::Ports ports = hinted_stream(rng, table, forest, 2500, setup.stale, setup.unions, setup.peel);
      bench.end_checked = true;
      bool sent = bench.burst(ports, table, 0.0);
      bench.end_checked = false;
      if (!sent) return false;

      for (int l = 0; l < LANES; l++)
        for (const Request& req : ports[l]) (req.op == UF_FIND ? finds : links)++;
      peel += bench.activity.taken[LANES];
      cycles += bench.activity.cycles();
      if (decode < decodes - 1) return true;

      double rate = cycles ? static_cast<double>(finds) / static_cast<double>(cycles) : 0.0;
      std::printf("  %s: %llu hinted lane finds in %llu cycles, %.3f finds per cycle, stale share %.2f",
                  name.c_str(), static_cast<unsigned long long>(finds), static_cast<unsigned long long>(cycles),
                  rate, setup.stale);
      if (setup.unions)
        std::printf(", %llu unions and boundary requests (U/F %.3f), %.3f lane requests per cycle",
                    static_cast<unsigned long long>(links), static_cast<double>(links) / static_cast<double>(finds),
                    static_cast<double>(finds + links) / static_cast<double>(cycles));
      if (setup.peel)
        std::printf(", %llu peel finds, %.3f peel finds per cycle", static_cast<unsigned long long>(peel),
                    static_cast<double>(peel) / static_cast<double>(cycles));
      std::printf("\n");
      if (setup.floor > 0.0 && rate < setup.floor)
        std::printf("  %s: %.3f finds per cycle, below %.1f\n", name.c_str(), rate, setup.floor);
      return rate >= setup.floor;
    });
  };
  hint_rate("uf_hint_rate_d17", 2, HintRun{0.15, 0, false, 3.6});
  hint_rate("uf_hint_rate_peel_d17", 2, HintRun{0.15, 0, true, 0.0});
  hint_rate("uf_hint_rate_unions_d17", 2, HintRun{0.15, 10, false, 0.0});
  hint_rate("uf_hint_rate_stale_d17", 2, HintRun{0.5, 0, false, 0.0});

  // Hinted requests in pass order
  //
  // The pass-ordered decodes again, with every lane request but a defect
  // hinted at its last end or, on a stale draw, at a vertex of its path.
  // Finds that end at a tagged child must name it as their root.
  passes_run("uf_hint_passes", 150, {3, 5, 9}, 0.25, 24, true);
  passes_run("uf_hint_passes_full_rate", 30, {17}, 0.0, 64, true);
  find_after_link("uf_hint_after_link", true);

  int passed = 0, failed = 0, listed = 0;
  for (const Outcome& outcome : outcomes) {
    if (outcome.pass) passed++;
    else if (known.count(outcome.name)) listed++;
    else failed++;
  }
  std::printf("%d passed, %d failed, %d known failures\n", passed, failed, listed);
  return failed || passed == 0 ? 1 : 0;
}
