// =============================================================================
// cq_model.h  Transaction-level reference model of Chandalar-QEC
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

namespace cqm {

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
constexpr int LARGEST_DISTANCE = 17;
constexpr int QUBIT_LIMIT      = LARGEST_DISTANCE * LARGEST_DISTANCE;
constexpr int STAB_LIMIT       = (QUBIT_LIMIT - 1) / 2;
constexpr int LAYER_LIMIT      = 2 * LARGEST_DISTANCE;
constexpr int HEADER_BITS      = 50;

constexpr int GRAPH_X = 0;
constexpr int GRAPH_Z = 1;
constexpr int XFRAME  = 0;
constexpr int ZFRAME  = 1;

// Smallest window, by distance, that sustains one round per 96 cycles
constexpr int SUSTAIN_WINDOW_MIN[LARGEST_DISTANCE + 1] = {
    0, 0, 0, 3, 0, 5, 0, 7, 0, 9, 0, 11, 0, 13, 0, 15, 0, 17};

// Rejection reason codes of ARM_STATUS
constexpr int REJECT_NONE     = 0;
constexpr int REJECT_DISTANCE = 1;
constexpr int REJECT_WINDOW   = 2;
constexpr int REJECT_MASK     = 3;
constexpr int REJECT_CUT      = 4;
constexpr int REJECT_PENDING  = 5;
constexpr int REJECT_LATE     = 6;
constexpr int REJECT_BUSY     = 7;
constexpr int REJECT_SUSTAIN  = 8;

// Sizes of one build, derived from its MAX_DISTANCE
struct Sizes {
  int max_distance = LARGEST_DISTANCE;
  int half_max     = 0;   // H
  int stab_max     = 0;
  int qubit_max    = 0;
  int layer_max    = 0;
  int stab_beats   = 0;
  int packet_beats = 0;
  int vertex_max   = 0;
  int spatial_edges = 0;

  explicit Sizes(int max_distance = LARGEST_DISTANCE);
};

// -----------------------------------------------------------------------------
// Geometry helpers
// -----------------------------------------------------------------------------
int  stab_count(int distance);                    // S = (d*d-1)/2
int  record_beats(int distance);                  // ceil((50+2d*d)/64)
bool stab_present(int graph, int distance, int row, int k);
int  stab_column(int graph, int row, int k);      // plaquette column j
int  stab_pos(const Sizes&, int graph, int row, int k);
int  pos_row(const Sizes&, int graph, int pos);
int  pos_k(const Sizes&, int graph, int pos);
bool pos_present(const Sizes&, int graph, int distance, int pos);
int  qubit_index(const Sizes&, int row, int col); // fixed index n

// -----------------------------------------------------------------------------
// Configuration bank
// -----------------------------------------------------------------------------
// Arrays have the size of the largest build. Entries past the STAB_MAX or
// QUBIT_MAX of the build stay zero.
struct Bank {
  int     max_distance = LARGEST_DISTANCE;
  int     distance     = LARGEST_DISTANCE;
  int     window       = LARGEST_DISTANCE;
  uint8_t spatial_class[2][QUBIT_LIMIT] = {};
  uint8_t time_class[2][STAB_LIMIT]     = {};
  bool    dead_stab[2][STAB_LIMIT]      = {};
  bool    dead_qubit[QUBIT_LIMIT]       = {};
  bool    cut[2][QUBIT_LIMIT]           = {};
  bool    valid_act[2][STAB_LIMIT]      = {};
  bool    valid_prep[2][STAB_LIMIT]     = {};

  // Reset default of a build
  static Bank make_default(int max_distance);

  // Validation reason code, REJECT_NONE when valid (PENDING, LATE and BUSY
  // excluded)
  int validate() const;
};

// -----------------------------------------------------------------------------
// Engine
// -----------------------------------------------------------------------------
enum Top { TOP_CLOSED = 0, TOP_OPEN_DISCARD = 1, TOP_OPEN_CARRY = 2 };

struct Geometry {
  int  distance      = 3;
  int  layers        = 1;
  int  commit_layers = 1;
  Top  top           = TOP_CLOSED;
  bool closure       = false;
};

struct Vertex {
  int layer = 0;
  int row   = 0;
  int k     = 0;

  bool operator<(const Vertex& other) const;
  bool operator==(const Vertex& other) const;
};

struct Toggle {
  int layer = 0;
  int row   = 0;
  int col   = 0;

  bool operator<(const Toggle& other) const;
  bool operator==(const Toggle& other) const;
};

// One correction edge as it leaves peeling, before routing
struct Correction {
  bool   time_edge = false;
  bool   boundary  = false;   // time edge into the time boundary
  int    layer     = 0;       // lower layer for a time edge
  int    row       = 0;       // qubit row, or stabilizer row for a time edge
  int    col       = 0;       // qubit column, or k for a time edge
  int    pos       = 0;       // position of a time edge
};

struct ClusterInfo {
  Vertex              root;             // tree root (anchor or lowest defect)
  Vertex              lowest_defect;
  int                 lowest_layer = 0;
  int                 defects      = 0;
  int                 size         = 0;
  bool                boundary     = false;
  bool                has_anchor   = false;
  Vertex              anchor;
  int                 anchor_edge  = 0;
  bool                peeled       = false;
  std::vector<Correction> corrections;
};

struct EngineResult {
  std::set<Toggle>         toggles;        // committed spatial toggles, XOR set
  std::set<int>            carries;        // carried positions, XOR set
  int                      steps = 0;      // G
  std::vector<int>         schedule;       // lowest-defect layer per peeled cluster, peel order
  std::vector<ClusterInfo> clusters;       // every cluster, ascending lowest defect
  std::vector<Correction>  corrections;    // every correction edge of peeled clusters

  // Largest final_layers allowed while peeled cluster i is worked on, which is
  // its lowest-defect layer less floor(G/2), clamped to 0..commit_layers. An
  // index past the schedule gives commit_layers.
  int allowed_final_layers(size_t cluster_index, int commit_layers) const;
};

// Cancellation invariant, throws InvariantError on a violation
struct InvariantError : std::runtime_error {
  using std::runtime_error::runtime_error;
};

EngineResult decode_window(const Bank& bank, int graph, const Geometry& geometry,
                           const std::vector<Vertex>& defects);

void check_cancellation(const Bank& bank, int graph, const Geometry& geometry,
                        const std::vector<Vertex>& defects, const EngineResult& result);

// -----------------------------------------------------------------------------
// Block model
// -----------------------------------------------------------------------------
struct ApbResult {
  bool     pslverr        = false;
  bool     data_checkable = false;
  uint32_t rdata          = 0;
  uint32_t mask           = 0;    // bits of rdata that are checkable
};

struct Record {
  uint32_t              round     = 0;
  uint8_t               epoch     = 0;
  uint8_t               status    = 0;
  bool                  logical_x = false;
  bool                  logical_z = false;
  int                   distance  = 0;
  std::vector<uint64_t> beats;    // full image, header included
};

// Status byte bits
constexpr int STATUS_GAP        = 0;
constexpr int STATUS_DISCARD    = 1;
constexpr int STATUS_HOLE       = 2;
constexpr int STATUS_SPAN       = 3;
constexpr int STATUS_TRANSITION = 4;
constexpr int STATUS_CLOSURE    = 5;
constexpr int STATUS_FINAL      = 6;

// Packet outcome as seen by the sequence rules
enum class Outcome { ACCEPTED, ACCEPTED_GAP, DISCARD, MALFORMED, JUMP };

// How the drop status of accepted rounds becomes known. With DECLARED, a
// window is decoded once every round in it is declared, so the caller holds
// DUT records until expected_available() and declares the rounds it learns
// from their HOLE flags.
enum class DropMode {
  NONE,       // every accepted round is stored, so a HOLE from the DUT is a failure
  DECLARED    // rounds wait for set_dropped / set_stored / declare_through
};

class Model {
 public:
  explicit Model(int max_distance);
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  const Sizes& sizes() const { return sizes_; }

  // Reset released; cycle is the first cycle with rst_n high
  void reset(uint64_t cycle);
  void set_drop_mode(DropMode mode);

  // Calls must come in cycle order. Within one cycle, packet_start and
  // packet come before apb and record_retired, which matches the RTL order
  // of a first beat ahead of a DISARM in the same cycle.

  // APB transfer completing in this cycle
  ApbResult apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint8_t strb);

  // First beat of a packet taken in this cycle. Optional: packet() makes the
  // first-beat decision itself when it was not called, which is exact only
  // when no APB transfer completed between the first and the last beat.
  void packet_start(uint64_t cycle, uint32_t round, bool final);

  // Whole packet, once its last beat is taken; data holds every beat
  Outcome packet(uint64_t first_beat_cycle, uint64_t last_beat_cycle, int beats,
                 uint32_t round, bool final, const std::vector<uint64_t>& data);

  // The DUT sent the last beat of a record in this cycle
  void record_retired(uint64_t cycle);

  // BACKPRESSURE is checkable only once the caller reports every stall cycle
  void track_backpressure(bool enable);
  void input_stall(uint64_t cycle);

  // Drop oracle for DropMode::DECLARED
  void set_dropped(uint32_t round);
  void set_stored(uint32_t round);
  void declare_through(uint32_t round);   // undeclared rounds up to round are stored

  // Expected irq level in a cycle: 1, 0, or -1 while it cannot be predicted
  int irq_expected(uint64_t cycle);

  bool   expected_available();
  Record pop_expected();
  size_t outstanding() const;             // accepted rounds without retired record
  size_t undeclared() const;              // accepted rounds awaiting drop status

  // Engine results of every decode, for checks and debug
  struct Decode {
    uint64_t              index       = 0;
    int                   graph       = 0;
    uint32_t              first_round = 0;
    Geometry              geometry;
    Bank                  bank;
    std::vector<uint32_t> rounds;     // round of each layer
    std::vector<bool>     holes;      // layer is a dropped round
    std::vector<Vertex>   defects;
    EngineResult          result;
  };
  std::function<void(const Decode&)>      on_decode;

  // Window as formed on the accepted rounds, which needs no drop status, so
  // it is known from the acceptance that completes it. Indices count the
  // accepted rounds since reset, dropped rounds included.
  struct Window {
    uint64_t first_index   = 0;
    uint32_t first_round   = 0;
    int      layers        = 0;
    int      commit_layers = 0;
    bool     closure       = false;
    uint64_t last_index    = 0;
    uint32_t last_round    = 0;
  };
  std::function<void(const Window&)>      on_window;
  std::function<void(const std::string&)> trace;

  // Arm state as it stands in a cycle after every call so far
  int  arm_state(uint64_t cycle) const;
  int  epoch() const;
  int  active_bank() const;
  const Bank& bank(int index) const;

 private:
  struct Impl;
  Sizes sizes_;
  std::shared_ptr<Impl> impl_;
};

}  // namespace cqm
