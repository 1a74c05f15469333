// Reference model of the Swellendam flow table
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <optional>
#include <random>
#include <vector>

namespace swl::flow {

enum class FlowBuild { Large, Small, Reduced };

struct FlowParams {
  unsigned tenants;
  unsigned depth;
  unsigned index_bits;
  unsigned result_entries;
  bool small;
  unsigned build_code;
};

const FlowParams& flow_params(FlowBuild build);

constexpr unsigned kWays = 4;
constexpr unsigned kKeyBits = 320;
constexpr unsigned kHashRows = 324;
constexpr unsigned kMaxMoves = 5;
constexpr unsigned kCmdQueueDepth = 8;
constexpr unsigned kIngressDepth = 4;
constexpr uint64_t kActionMask = (1ull << 48) - 1;
constexpr uint64_t kStatMask = (1ull << 48) - 1;

// 320-bit key, word 0 holds bits 63:0
struct Key {
  std::array<uint64_t, 5> word{};

  bool bit(unsigned i) const { return (word[i / 64] >> (i % 64)) & 1; }
  void set_bit(unsigned i) { word[i / 64] |= 1ull << (i % 64); }
  bool operator==(const Key& other) const { return word == other.word; }
  bool operator!=(const Key& other) const { return word != other.word; }
  bool operator<(const Key& other) const { return word < other.word; }
};

Key random_key(std::mt19937_64& rng);
Key single_bit_key(unsigned bit);

enum Opcode : unsigned { OpInsert = 0, OpUpdate = 1, OpDelete = 2, OpBad = 3 };

enum CmdStatus : unsigned {
  CmdOk = 0,
  CmdExists = 1,
  CmdNotFound = 2,
  CmdFull = 3,
  CmdQuota = 4,
  CmdDisabled = 5,
  CmdBadOpcode = 6
};

enum LookupStatus : unsigned { LookupHit = 0, LookupMiss = 1, LookupDisabled = 2 };

const char* cmd_status_name(unsigned status);

struct Location {
  unsigned way = 0;
  unsigned index = 0;
  bool operator==(const Location& other) const { return way == other.way && index == other.index; }
};

struct Slot {
  bool valid = false;
  unsigned tenant = 0;
  Key key;
  uint64_t action = 0;
};

struct Move {
  Location from;
  Location to;
};

// Outcome of the candidate check and the cuckoo search for one key
struct Placement {
  unsigned status = CmdOk;
  Location location;
  unsigned moves = 0;
  // Writes in issue order, from the free end back to the new key's slot
  std::vector<Move> chain;
  // Search nodes passed after the first pass
  unsigned search_passes = 0;
};

// The four ways with their H3 matrices
class FlowWays {
 public:
  explicit FlowWays(const FlowParams& params);

  unsigned depth() const { return depth_; }
  uint32_t row(unsigned way, unsigned row) const { return matrix_[way][row]; }
  void set_row(unsigned way, unsigned row, uint32_t value);
  void randomize_matrices(std::mt19937_64& rng);
  void clear();

  unsigned index(unsigned way, unsigned tenant, const Key& key) const;
  std::array<unsigned, kWays> candidates(unsigned tenant, const Key& key) const;
  const Slot& at(Location location) const { return slot_[location.way][location.index]; }
  void write(Location location, const Slot& slot) { slot_[location.way][location.index] = slot; }

  std::optional<Location> find(unsigned tenant, const Key& key) const;
  // INSERT placement ignoring presence and quota: a free candidate, else the search
  Placement place(unsigned tenant, const Key& key) const;
  unsigned occupied() const;

 private:
  unsigned depth_;
  uint32_t index_mask_;
  std::array<std::array<uint32_t, kHashRows>, kWays> matrix_{};
  std::array<std::vector<Slot>, kWays> slot_;
};

struct Command {
  unsigned opcode = OpInsert;
  unsigned tenant = 0;
  unsigned tag = 0;
  Key key;
  uint64_t action = 0;
};

struct Response {
  unsigned tag = 0;
  unsigned tenant = 0;
  unsigned status = 0;
  unsigned way = 0;
  unsigned index = 0;
  unsigned moves = 0;
  uint32_t seq = 0;
};

struct Event {
  Key key;
  uint64_t action = 0;
  unsigned tenant = 0;
  unsigned way = 0;
  unsigned index = 0;
  uint32_t seq = 0;
};

struct LookupResult {
  unsigned status = LookupMiss;
  uint64_t action = 0;
};

struct TenantConfig {
  bool enable = false;
  unsigned entry_limit = 0;
  unsigned age_limit = 0;
  unsigned guaranteed = 0;
  unsigned shared = 0;
};

// Per-tenant statistics, in register order
enum TenantStat : unsigned {
  StatLookups,
  StatHits,
  StatMisses,
  StatInserts,
  StatInsertFails,
  StatDeletes,
  StatAged,
  StatCreditStall,
  TenantStats
};

// Global statistics, in register order
enum GlobalStat : unsigned { StatMoves, StatPasses, StatDepth0, StatDepthFull = StatDepth0 + kMaxMoves + 1, GlobalStats };

// Register offsets
namespace reg {
constexpr unsigned kId = 0x0000;
constexpr unsigned kCtrl = 0x0004;
constexpr unsigned kStatus = 0x0008;
constexpr unsigned kErrStatus = 0x000C;
constexpr unsigned kIrqMask = 0x0010;
constexpr unsigned kErrTenant = 0x0014;
constexpr unsigned kSweepInterval = 0x0018;
constexpr unsigned kWeights = 0x001C;
constexpr unsigned kSharedInUse = 0x0020;
constexpr unsigned kEntries = 0x0024;
constexpr unsigned kGlobalStats = 0x0040;
constexpr unsigned kGlobalStatClear = 0x00C0;
constexpr unsigned kTenantBase = 0x0400;
constexpr unsigned kTenantStride = 0x20;
constexpr unsigned kTenantCtrl = 0x00;
constexpr unsigned kEntryLimit = 0x04;
constexpr unsigned kAgeLimit = 0x08;
constexpr unsigned kQuota = 0x0C;
constexpr unsigned kTenantEntries = 0x10;
constexpr unsigned kCredits = 0x14;
constexpr unsigned kMatrixBase = 0x1000;
constexpr unsigned kMatrixWayStride = 0x800;
constexpr unsigned kStatBase = 0x8000;
constexpr unsigned kStatStride = 0x80;
constexpr unsigned kStatClear = 0x40;
constexpr unsigned kErrCreditOverflow = 1u << 0;
constexpr unsigned kErrBadTenant = 1u << 1;
constexpr unsigned kErrFull = 1u << 2;

inline unsigned tenant(unsigned t, unsigned offset) { return kTenantBase + kTenantStride * t + offset; }
inline unsigned matrix(unsigned way, unsigned row) { return kMatrixBase + kMatrixWayStride * way + 4 * row; }
inline unsigned stat(unsigned t, unsigned counter) { return kStatBase + kStatStride * t + 8 * counter; }
inline unsigned global_stat(unsigned counter) { return kGlobalStats + 8 * counter; }
}  // namespace reg

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  bool error_known = true;
  // Bits of data that the model knows exactly
  uint32_t mask = 0xffffffffu;
};

// The whole block at commit granularity: commands and removals are applied in
// commit sequence order, registers and statistics follow them
class FlowModel {
 public:
  explicit FlowModel(FlowBuild build);

  const FlowParams& params() const { return params_; }
  FlowBuild build() const { return build_; }
  void reset();

  // Commits
  Response commit(const Command& command);
  // A removal of the entry at location; false when the slot does not hold an
  // entry of that tenant, which no committed removal can do
  bool remove(Location location, unsigned tenant, Event* event);
  uint32_t next_seq() const { return next_seq_; }
  const Placement& last_placement() const { return last_placement_; }

  // Table state
  LookupResult lookup(unsigned tenant, const Key& key) const;
  std::optional<uint64_t> value(unsigned tenant, const Key& key) const;
  std::optional<Location> location(unsigned tenant, const Key& key) const { return ways_.find(tenant, key); }
  const FlowWays& ways() const { return ways_; }
  void randomize_matrices(std::mt19937_64& rng) { ways_.randomize_matrices(rng); }
  unsigned entries(unsigned tenant) const { return entries_[tenant]; }
  unsigned total_entries() const;
  // Consistency of the ways, the dictionaries and the entry counts
  bool consistent() const;

  // Configuration as the registers hold it
  TenantConfig& tenant(unsigned t) { return tenant_[t]; }
  const TenantConfig& tenant(unsigned t) const { return tenant_[t]; }
  bool sweep_enable() const { return ctrl_ & 1; }
  unsigned sweep_interval() const { return sweep_interval_ < 4 ? 4 : sweep_interval_; }
  unsigned lookup_weight() const { return (weights_ & 0xff) ? (weights_ & 0xff) : 1; }
  unsigned cmd_weight() const { return ((weights_ >> 8) & 0xff) ? ((weights_ >> 8) & 0xff) : 1; }
  uint64_t sweep_cycles() const { return uint64_t(kWays) * params_.depth * sweep_interval(); }

  // Events seen at the ports
  void count_lookup(unsigned tenant, unsigned status);
  void count_bad_tenant(unsigned tenant);
  void count_credit_overflow(unsigned tenant);
  uint64_t stat(unsigned tenant, unsigned counter) const { return tenant_stat_[tenant][counter]; }
  uint64_t global_stat(unsigned counter) const { return global_stat_[counter]; }
  uint32_t err_status() const { return err_status_; }
  bool irq() const { return err_status_ & irq_mask_; }

  // Registers. in_use feeds the QUOTA write check, cmd_idle the matrix write
  // check; both are states the commit model cannot see.
  ApbResult apb_write(unsigned address, uint32_t data, unsigned strobe, bool cmd_idle = true);
  ApbResult apb_read(unsigned address);
  void set_in_use(unsigned tenant, unsigned count) { in_use_[tenant] = count; }
  void set_credits(unsigned tenant, unsigned count) { credits_[tenant] = count; }

 private:
  void count_tenant(unsigned tenant, unsigned counter, uint64_t amount = 1);
  void count_global(unsigned counter, uint64_t amount = 1);
  void raise_error(unsigned cause, unsigned tenant);
  bool all_disabled() const;
  std::optional<uint64_t*> counter_at(unsigned address, bool* high);

  FlowBuild build_;
  FlowParams params_;
  FlowWays ways_;
  std::vector<std::map<Key, uint64_t>> dictionary_;
  std::vector<unsigned> entries_;
  std::vector<TenantConfig> tenant_;
  std::vector<unsigned> in_use_;
  std::vector<unsigned> credits_;
  std::vector<std::array<uint64_t, TenantStats>> tenant_stat_;
  std::vector<std::array<uint16_t, TenantStats>> tenant_hold_;
  std::array<uint64_t, GlobalStats> global_stat_{};
  std::array<uint16_t, GlobalStats> global_hold_{};
  uint32_t next_seq_ = 0;
  uint32_t ctrl_ = 0;
  uint32_t err_status_ = 0;
  uint32_t irq_mask_ = 0;
  uint32_t err_tenant_ = 0;
  uint32_t sweep_interval_ = 64;
  uint32_t weights_ = 0x010f;
  Placement last_placement_;
};

// Fill of the table before the first FULL, with random matrices and keys
struct FillFigure {
  double fill = 0;
  unsigned inserted = 0;
  uint64_t passes = 0;
  std::array<unsigned, kMaxMoves + 2> depth{};
};

FillFigure measure_fill(FlowBuild build, bool all_tenants, uint64_t seed);

}  // namespace swl::flow
