// Reference model of Swellendam-LPM for the top-level testbench
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

namespace swl {

// ---------------------------------------------------------------------------
// Builds

enum class Build { Large, Small, Reduced };

struct BuildParams {
  unsigned tenants;           // T
  unsigned banks;             // NB, slots per family
  unsigned bank_words;        // 64-bit filter words per bank
  unsigned contexts;          // C
  unsigned reads;             // R
  unsigned data_width;        // AXI data width in bits
  unsigned beats_per_bucket;  // 1 large, 2 small
  unsigned id_width;          // ARID width
  unsigned update_contexts;   // U
  unsigned budget_max;        // B_MAX
  unsigned bank_words_log2;
};

const BuildParams& params(Build build);

// Fixed sizes
constexpr unsigned kMatrixRows = 137;
constexpr unsigned kMaxSlots = 32;
constexpr unsigned kBucketBytes = 64;
constexpr uint8_t kLenUnused = 255;
constexpr unsigned kFamilyV4 = 0;
constexpr unsigned kFamilyV6 = 1;

// ---------------------------------------------------------------------------
// Keys

// A 128-bit key. hi holds bits 127:64 and lo bits 63:0. An IPv4 address sits
// in bits 127:96 with bits 95:0 zero.
struct Key {
  uint64_t hi = 0;
  uint64_t lo = 0;

  static Key ipv4(uint32_t address);
  static Key ipv6(uint64_t hi, uint64_t lo);

  bool bit(unsigned index) const;          // bit of weight 2^index, 0 to 127
  void set_bit(unsigned index, bool value);
  Key masked(unsigned length) const;       // keeps the length most significant bits
  uint32_t v4() const { return static_cast<uint32_t>(hi >> 32); }

  bool operator==(const Key& other) const { return hi == other.hi && lo == other.lo; }
  bool operator!=(const Key& other) const { return !(*this == other); }
  bool operator<(const Key& other) const {
    return hi != other.hi ? hi < other.hi : lo < other.lo;
  }
};

std::string to_string(const Key& key, unsigned family);

// ---------------------------------------------------------------------------
// Configuration, mirroring the registers in natural units

using Matrix = std::array<uint64_t, kMatrixRows>;

struct FamilyConfig {
  std::array<uint8_t, kMaxSlots> lengths;  // slot length codes, 255 unused
  uint32_t region_base = 0;                // REGION 11:0, word
  uint32_t region_log2 = 0;                // REGION 19:16
  uint64_t table_base = 0;                 // byte address, bits 39:6
  uint32_t table_log2 = 0;                 // log2 of the bucket count
  uint64_t salt = 0;
  bool default_valid = false;
  uint32_t default_nexthop = 0;            // 24 bits

  FamilyConfig() { lengths.fill(kLenUnused); }

  // Number of slots whose code is not 255
  unsigned valid_slots() const;
  // Slot holding the length, or -1
  int slot_of(unsigned length) const;
};

struct BankConfig {
  std::array<FamilyConfig, 2> family;
  uint32_t budget = 0;                     // 1 to B_MAX to pass the checks
};

struct TenantConfig {
  bool enable = false;
  unsigned active_bank = 0;
  uint32_t weight = 1;
  uint32_t guarantee = 0;
  uint32_t shared_max = 0;
  uint64_t window_base = 0;                // byte address, bits 39:6
  uint32_t window_log2 = 0;                // 6 to 40 to pass the checks
  std::array<BankConfig, 2> bank;
};

struct Config {
  Build build = Build::Large;
  Matrix matrix{};
  bool enable = false;                     // CTRL.ENABLE
  uint32_t irq_mask = 0;
  uint32_t update_weight = 1;
  std::vector<TenantConfig> tenant;        // T entries

  Config() : Config(Build::Large) {}
  explicit Config(Build b);                // register reset values
  const BuildParams& p() const { return params(build); }
};

// Configuration checks of one tenant's window and one of its banks. Returns
// one line per failed rule, empty when everything passes.
std::vector<std::string> check_bank(const Config& config, unsigned tenant, unsigned bank);
bool bank_passes(const Config& config, unsigned tenant, unsigned bank);

// CHECK_STATUS fields
enum CheckBit : uint32_t {
  kCheckWindow = 1u << 0,
  kCheckLengths = 1u << 1,
  kCheckRegion = 1u << 2,
  kCheckTable = 1u << 3,
  kCheckFamilyOverlap = 1u << 4,
  kCheckBudget = 1u << 5,
  kCheckShadowLengths = 1u << 6,
  kCheckCrossFamily = 1u << 7,
  kCheckTenantRegion = 1u << 8,
  kCheckTenantWindow = 1u << 9,
  kCheckSwitch = 1u << 31,
};
constexpr unsigned kCheckTenantShift = 16;
constexpr unsigned kCheckOtherShift = 24;

// Checks of an enabling TENANT_CTRL write or of an epoch switch
struct CheckOutcome {
  std::vector<std::string> failures;
  uint32_t status = 0;   // CHECK_STATUS after a refusal
  bool passed() const { return failures.empty(); }
};

// Configuration and isolation checks of a TENANT_CTRL write that enables the
// tenant with the bank. draining and commanding give, per tenant, a busy
// drain and an update command in flight; empty vectors mean none.
CheckOutcome enable_checks(const Config& config, unsigned tenant, unsigned bank,
                           const std::vector<bool>& draining = {},
                           const std::vector<bool>& commanding = {});
// Checks of an EPOCH_SWITCH of the tenant to its shadow bank
CheckOutcome switch_checks(const Config& config, unsigned tenant, const std::vector<bool>& draining = {});
// Filter word that lies in a counting region of either bank of another tenant
bool word_of_other_tenant(const Config& config, unsigned tenant, unsigned word);
std::string check_status_string(uint32_t status);

// ---------------------------------------------------------------------------
// Register map

struct ApbWrite {
  uint16_t address;
  uint32_t data;
};

namespace reg {
constexpr uint16_t kId = 0x0000;
constexpr uint16_t kCtrl = 0x0004;
constexpr uint16_t kStatus = 0x0008;
constexpr uint16_t kErrStatus = 0x000C;
constexpr uint16_t kIrqMask = 0x0010;
constexpr uint16_t kErrTenant = 0x0014;
constexpr uint16_t kUpdateWeight = 0x0018;
constexpr uint16_t kDrainBusy = 0x001C;
constexpr uint16_t kSharedInUse = 0x0020;
constexpr uint16_t kCheckStatus = 0x0024;
constexpr uint16_t kMatrixBase = 0x0400;
constexpr uint16_t kTenantBase = 0x1000;
constexpr uint16_t kTenantStride = 0x40;
constexpr uint16_t kTenantCtrl = 0x00;
constexpr uint16_t kWeight = 0x04;
constexpr uint16_t kGuarantee = 0x08;
constexpr uint16_t kSharedMax = 0x0C;
constexpr uint16_t kWindowLo = 0x10;
constexpr uint16_t kWindowHi = 0x14;
constexpr uint16_t kWindowLog2 = 0x18;
constexpr uint16_t kCharged = 0x1C;
constexpr uint16_t kTenantStatus = 0x20;
constexpr uint16_t kBankBase = 0x4000;
constexpr uint16_t kBankTenantStride = 0x400;
constexpr uint16_t kBankStride = 0x200;
constexpr uint16_t kFamilyStride = 0x80;
constexpr uint16_t kLengths = 0x00;
constexpr uint16_t kRegion = 0x20;
constexpr uint16_t kTableLo = 0x24;
constexpr uint16_t kTableHi = 0x28;
constexpr uint16_t kTableLog2 = 0x2C;
constexpr uint16_t kSaltLo = 0x30;
constexpr uint16_t kSaltHi = 0x34;
constexpr uint16_t kDefault = 0x38;
constexpr uint16_t kBudget = 0x100;
constexpr uint16_t kStatsBase = 0x8000;
constexpr uint16_t kStatsStride = 0x40;
constexpr uint16_t kStatLookups = 0x00;
constexpr uint16_t kStatReads = 0x08;
constexpr uint16_t kStatFpReads = 0x10;
constexpr uint16_t kStatAdmissionStalls = 0x18;
constexpr uint16_t kStatCreditStalls = 0x20;
constexpr uint16_t kStatClear = 0x28;

uint16_t matrix_lo(unsigned row);
uint16_t matrix_hi(unsigned row);
uint16_t tenant(unsigned tenant, uint16_t offset);
uint16_t family(unsigned tenant, unsigned bank, unsigned family, uint16_t offset);
uint16_t budget(unsigned tenant, unsigned bank);
// LO word of a statistics counter; its HI word is four bytes above
uint16_t stat(unsigned tenant, uint16_t offset);
}  // namespace reg

// Per-tenant statistics counters, in register order
enum class Stat : unsigned { Lookups, Reads, FpReads, AdmissionStalls, CreditStalls };
constexpr unsigned kStatCount = 5;
constexpr unsigned kStatWidth = 48;
uint16_t stat_offset(Stat stat);
const char* to_string(Stat stat);

// ERR_STATUS bits
enum ErrCause : uint32_t {
  kErrCreditOverflow = 1u << 0,
  kErrReadResp = 1u << 1,
  kErrOverflowWindow = 1u << 2,
  kErrDrainDone = 1u << 3,
  kErrUpdate = 1u << 4,
  kErrBadTenant = 1u << 5,
};

// Writes that program the block from reset: the matrix while the engine is
// disabled, then per tenant both banks, live registers and window, the
// guarantees, then ACTIVE_BANK with ENABLE clear, then ENABLE, and
// CTRL.ENABLE last. With skip_reset_values, registers that would be written
// with their reset value are left out. The sequence draws no PSLVERR when
// every enabled tenant's active bank passes check_bank and the guarantees sum
// to at most C; otherwise the offending writes are refused by the block as
// they would be for software.
std::vector<ApbWrite> program_writes(const Config& config, bool skip_reset_values = false);

// Writes of one bank (both families and the budget)
std::vector<ApbWrite> bank_writes(const Config& config, unsigned tenant, unsigned bank);

// Value that a configuration register holds for this configuration. Returns
// false for addresses that are not RW configuration registers.
bool config_register(const Config& config, uint16_t address, uint32_t& value);

// Status inputs that the register rules depend on but that come from traffic.
// Defaults describe an idle block.
struct RegisterStatus {
  bool idle = true;                                // STATUS.IDLE
  std::vector<std::array<bool, 2>> bank_in_use;    // per tenant and bank
  std::vector<bool> drain_busy;                    // per tenant
  std::vector<uint32_t> charged;                   // CHARGED per tenant
  uint32_t shared_in_use = 0;                      // SHARED_IN_USE
  uint32_t err_status = 0;                         // ERR_STATUS
  uint32_t err_tenant = 0;                         // ERR_TENANT
  std::vector<bool> commanding;                    // per tenant, an update command in flight
  // Statistics counters per tenant, indexed by Stat
  std::vector<std::array<uint64_t, kStatCount>> statistics;
};

struct ApbResponse {
  bool slverr = false;
  uint32_t rdata = 0;
};

// Register file model. It keeps the register state as a Config and answers
// each APB access with PSLVERR and read data. A write that succeeds updates
// the Config, and a refused write changes nothing.
class RegisterModel {
 public:
  explicit RegisterModel(Build build);

  ApbResponse write(uint16_t address, uint32_t data, uint8_t strb = 0xF);
  ApbResponse read(uint16_t address) const;
  // EPOCH_SWITCH of the tenant as the register file answers it: false when
  // refused by the drain or the checks
  bool epoch_switch(unsigned tenant);
  uint32_t check_status() const { return check_status_; }

  // Reason of the last refused write, empty after a write that succeeded
  const std::string& last_error() const { return last_error_; }

  // Listed register addresses of this build
  bool mapped(uint16_t address) const;

  Config& config() { return config_; }
  const Config& config() const { return config_; }
  RegisterStatus& status() { return status_; }
  const RegisterStatus& status() const { return status_; }

 private:
  ApbResponse refuse(const std::string& reason);
  bool bank_write_allowed(unsigned tenant, unsigned bank, std::string& reason) const;

  Config config_;
  RegisterStatus status_;
  std::string last_error_;
  uint32_t check_status_ = 0;
  // Bits 47:32 captured by the last read of each counter's LO word
  mutable std::vector<std::array<uint32_t, kStatCount>> captured_high_;
};

// ---------------------------------------------------------------------------
// Hash

// x[136:9] = key masked to the length, x[8:1] = length, x[0] = family
struct HashInput {
  std::array<uint64_t, 3> words{};  // bit i of x in words[i / 64] bit i % 64
  bool bit(unsigned index) const { return (words[index / 64] >> (index % 64)) & 1; }
};

HashInput hash_input(const Key& key, unsigned length, unsigned family);
uint64_t h3(const Matrix& matrix, const HashInput& x);
// h = H3(M, x) ^ salt
uint64_t lpm_hash(const Matrix& matrix, const Key& key, unsigned length, unsigned family,
                  uint64_t salt);

struct FilterProbe {
  uint32_t word;                  // region_base | (h[11:0] & region mask)
  std::array<unsigned, 3> bits;   // h[17:12], h[23:18], h[29:24]
  uint64_t mask() const;          // the three bits as one word mask
};

FilterProbe filter_probe(uint64_t hash, const FamilyConfig& family);
// table_base | ((h[63:30] & table mask) << 6)
uint64_t bucket_address(uint64_t hash, const FamilyConfig& family);

// ---------------------------------------------------------------------------
// Buckets

using Bucket = std::array<uint8_t, kBucketBytes>;

struct Entry {
  Key prefix;          // IPv4 prefix in bits 127:96
  uint8_t length = 0;
  uint8_t tenant = 0;
  uint32_t nexthop = 0;
};

struct BucketHeader {
  uint8_t entry_valid = 0;     // 4 bits
  bool overflow_valid = false;
  uint64_t overflow_ptr = 0;   // bucket index, 34 bits
};

unsigned entries_per_bucket(unsigned family);  // 4 IPv4, 2 IPv6
unsigned entry_offset(unsigned family, unsigned index);

BucketHeader get_header(const Bucket& bucket);
void set_header(Bucket& bucket, const BucketHeader& header);
Entry get_entry(const Bucket& bucket, unsigned family, unsigned index);
void set_entry(Bucket& bucket, unsigned family, unsigned index, const Entry& entry);

// Beat of a bucket as 32-bit words, word i holding bits 32i+31:32i of the
// beat (the layout of a wide simulator signal). words must hold
// data_width / 32 entries.
void bucket_beat_words(const Bucket& bucket, unsigned beat, unsigned beats, uint32_t* words);

// Bucket memory and read errors, shared by the table builder, the transaction
// model and the testbench memory. An absent bucket reads as all zeros.
class MemoryImage {
 public:
  Bucket read(uint64_t address) const;
  bool contains(uint64_t address) const { return buckets_.count(address) != 0; }
  Bucket& at(uint64_t address);  // creates a zero bucket when absent
  void erase(uint64_t address) { buckets_.erase(address); }
  const std::map<uint64_t, Bucket>& buckets() const { return buckets_; }

  // Reads of a marked bucket return SLVERR on the beats in beat_mask.
  void mark_error(uint64_t address, unsigned beat_mask = ~0u);
  void clear_error(uint64_t address) { errors_.erase(address); }
  unsigned error_beats(uint64_t address) const;  // 0 when the read is OKAY
  bool read_fails(uint64_t address, unsigned beats) const;
  const std::map<uint64_t, unsigned>& errors() const { return errors_; }

 private:
  std::map<uint64_t, Bucket> buckets_;
  std::map<uint64_t, unsigned> errors_;
};

// Filter banks as software loads them: NB banks of words per bank
class FilterArrays {
 public:
  explicit FilterArrays(Build build);
  uint64_t word(unsigned bank, unsigned index) const;
  void set_word(unsigned bank, unsigned index, uint64_t value);
  void set_bits(unsigned bank, unsigned index, uint64_t mask);
  unsigned banks() const { return banks_; }
  unsigned words() const { return words_; }
  // Words that are not zero, for loading the block
  std::vector<std::pair<unsigned, unsigned>> nonzero_words() const;

 private:
  unsigned banks_;
  unsigned words_;
  std::vector<uint64_t> data_;
};

// ---------------------------------------------------------------------------
// Routes and the table builder

struct Route {
  unsigned tenant = 0;
  unsigned family = 0;
  Key prefix;            // bits below the length are cleared on insertion
  unsigned length = 0;
  uint32_t nexthop = 0;  // 24 bits
};

enum class AddStatus {
  Added,            // placed in its primary bucket
  AddedOverflow,    // placed in an overflow bucket
  Replaced,         // same prefix was present, next hop replaced
  LengthInactive,   // length is not a slot length of the bank
  NeedsSecondHop,   // primary and overflow bucket both full
  WindowFull,       // no free bucket for an overflow in the window
  FamilyConflict,   // the bucket already holds entries of the other family
};

const char* to_string(AddStatus status);

// Software's side: places routes in buckets of one configuration bank,
// allocates overflow buckets in the tenant's window outside its tables, and
// keeps counting filters whose set bits go to the filter arrays. The Config
// is referenced and must outlive the builder.
class TableBuilder {
 public:
  explicit TableBuilder(const Config& config);

  // Bank defaults to the tenant's active bank
  AddStatus add(const Route& route, int bank = -1);
  // Clears the entry's valid bit and writes length 255, as a DELETE does,
  // and drops its filter bits when no other route needs them.
  bool remove(const Route& route, int bank = -1);

  // Special cases for tests
  // Sets the filter bits of (key, length) in the bank slot of that length
  // without adding a route, so the slot becomes a candidate for the key.
  void inject_false_positive(unsigned tenant, unsigned family, const Key& key,
                             unsigned length, int bank = -1);
  // Same for every slot length of the family
  void inject_all_false_positives(unsigned tenant, unsigned family, const Key& key,
                                  int bank = -1);
  // Links a bucket to an overflow bucket (pointer = address / 64). The
  // target may lie outside the window on purpose.
  void link(uint64_t primary_address, uint64_t overflow_address);
  // Read errors for the memory model to serve
  void mark_error(uint64_t address, unsigned beat_mask = ~0u) {
    memory_.mark_error(address, beat_mask);
  }

  // Primary bucket address of a prefix
  uint64_t primary_address(const Route& route, int bank = -1) const;

  MemoryImage& memory() { return memory_; }
  const MemoryImage& memory() const { return memory_; }
  FilterArrays& filters() { return filters_; }
  const FilterArrays& filters() const { return filters_; }
  const std::vector<Route>& routes() const { return routes_; }
  uint64_t overflow_buckets() const { return overflow_count_; }

 private:
  unsigned bank_of(unsigned tenant, int bank) const;
  bool bucket_free(uint64_t address) const;
  std::optional<uint64_t> allocate_overflow(unsigned tenant);
  void count_bits(unsigned slot, const FilterProbe& probe, int delta);

  const Config& config_;
  MemoryImage memory_;
  FilterArrays filters_;
  std::vector<Route> routes_;
  std::map<uint64_t, unsigned> bucket_family_;
  std::map<unsigned, uint64_t> overflow_cursor_;
  std::map<std::pair<unsigned, unsigned>, std::array<uint32_t, 64>> counts_;
  uint64_t overflow_count_ = 0;
};

// ---------------------------------------------------------------------------
// Trie

struct Match {
  unsigned length;
  uint32_t nexthop;
};

// Plain binary trie of one tenant and family
class Trie {
 public:
  Trie();
  ~Trie();
  Trie(Trie&&) noexcept;
  Trie& operator=(Trie&&) noexcept;

  void insert(const Key& prefix, unsigned length, uint32_t nexthop);
  bool erase(const Key& prefix, unsigned length);
  // Longest match over routes whose length is allowed (all when null)
  std::optional<Match> lookup(const Key& key, unsigned family,
                              const std::array<bool, 129>* allowed = nullptr) const;
  size_t size() const { return size_; }

 private:
  struct Node;
  std::unique_ptr<Node> root_;
  size_t size_ = 0;
};

// Tries of every tenant and family
class TrieSet {
 public:
  explicit TrieSet(unsigned tenants);
  Trie& at(unsigned tenant, unsigned family) { return tries_.at(tenant * 2 + family); }
  const Trie& at(unsigned tenant, unsigned family) const { return tries_.at(tenant * 2 + family); }
  void insert(const Route& route);
  bool erase(const Route& route);

 private:
  std::vector<Trie> tries_;
};

// ---------------------------------------------------------------------------
// Lookups and the transaction model

enum class Status : unsigned { Hit = 0, Default = 1, Miss = 2, Error = 3 };

const char* to_string(Status status);

struct LookupRequest {
  Key key;
  uint16_t tag = 0;
  unsigned tenant = 0;
  unsigned family = 0;
};

// 160-bit request TDATA as 32-bit words, word 0 holding bits 31:0
void pack_request(const LookupRequest& request, uint32_t words[5]);

struct Result {
  uint16_t tag = 0;
  unsigned tenant = 0;
  unsigned family = 0;
  Status status = Status::Miss;
  unsigned length = 0;
  uint32_t nexthop = 0;

  uint64_t pack() const;
  static Result unpack(uint64_t word);
  bool operator==(const Result& other) const { return pack() == other.pack(); }
};

std::string to_string(const Result& result);

// What admission stamped on a lookup
struct Admission {
  bool enabled = false;   // CTRL.ENABLE and TENANT_CTRL.ENABLE
  unsigned bank = 0;      // active bank
};

Admission admission_of(const Config& config, unsigned tenant);

struct BucketRead {
  uint64_t address;
  bool overflow;
  unsigned slot;
  unsigned length;
  unsigned round;
  bool error;       // the memory answers with an error response
};

enum class Outcome { Miss, Hit, Error };

struct Candidate {
  unsigned slot;
  unsigned length;
  uint64_t hash;
  uint64_t address;   // primary bucket
  bool probed;        // its round was made
  Outcome outcome;
  Match match;        // for Hit
  uint32_t cause;     // kErrReadResp or kErrOverflowWindow for Error
};

struct Prediction {
  bool dropped = false;                // tenant of T or above, no result
  Result result;
  std::vector<Candidate> candidates;   // slot order
  // Reads by round, the primaries of a round in slot order followed by the
  // overflow reads of that round in slot order. The order at the memory
  // within a round is free.
  std::vector<BucketRead> reads;
  unsigned rounds = 0;
  uint32_t err_causes = 0;             // from every read and overflow pointer
  uint32_t decisive_err_causes = 0;    // from the candidates up to the decision
};

// Reads of candidates that resolved as MISS: the primary, and the overflow
// read when one followed
unsigned false_positive_reads(const Prediction& prediction);

// Tenant whose window holds the address, or -1. Windows of random_config are
// disjoint; with overlapping windows the lowest tenant is returned.
int tenant_of_address(const Config& config, uint64_t address);

// Predicts one lookup: result, candidates and the exact reads
Prediction predict(const Config& config, const FilterArrays& filters, const MemoryImage& memory,
                   const LookupRequest& request, const Admission& admission);
// Uses the configuration's current enables and active bank
Prediction predict(const Config& config, const FilterArrays& filters, const MemoryImage& memory,
                   const LookupRequest& request);

// No false negative: for a table whose filters hold every route, a lookup
// that is not ERROR must give the trie's longest match over the bank's slot
// lengths (HIT), or DEFAULT/MISS when there is none. Returns an empty string
// when the prediction agrees.
std::string check_against_trie(const Config& config, const TrieSet& tries,
                               const LookupRequest& request, const Admission& admission,
                               const Prediction& prediction);

// ---------------------------------------------------------------------------
// Scoreboard

// Statistics counters that follow from the admitted lookups alone
struct TenantStatistics {
  uint64_t lookups = 0;
  uint64_t reads = 0;
  uint64_t fp_reads = 0;
};

// Expected results per tenant in request order, and read totals per tenant
class Scoreboard {
 public:
  explicit Scoreboard(unsigned tenants);

  // Call at the request handshake. Dropped lookups are ignored.
  void expect(const Prediction& prediction);
  // Call at each result handshake. Returns an empty string on a match,
  // otherwise a message; the result is consumed either way.
  std::string check(uint64_t result_word);

  size_t pending(unsigned tenant) const { return queues_.at(tenant).size() - heads_.at(tenant); }
  size_t pending() const;
  uint64_t expected_reads(unsigned tenant) const { return reads_.at(tenant); }
  uint64_t expected_reads() const;
  uint64_t checked() const { return checked_; }
  uint64_t errors() const { return errors_; }
  // Counters since reset or since the tenant's last statistics clear
  const TenantStatistics& statistics(unsigned tenant) const { return statistics_.at(tenant); }
  void clear_statistics(unsigned tenant) { statistics_.at(tenant) = TenantStatistics{}; }

 private:
  std::vector<std::vector<Result>> queues_;
  std::vector<size_t> heads_;
  std::vector<uint64_t> reads_;
  std::vector<TenantStatistics> statistics_;
  uint64_t checked_ = 0;
  uint64_t errors_ = 0;
};

// ---------------------------------------------------------------------------
// Random stimulus with fixed seeds

struct RandomConfigOptions {
  unsigned v4_slots = 8;       // slot lengths per family, capped at NB
  unsigned v6_slots = 8;
  unsigned table_log2 = 8;     // buckets per table
  unsigned budget = 0;         // 0 picks 1 to B_MAX at random
  bool defaults = true;        // random default routes
  bool enable = true;          // tenants and engine enabled
};

// Legal configuration: disjoint windows of 2^32 bytes per tenant, disjoint
// filter regions per tenant and family, both banks equal.
Config random_config(Build build, uint64_t seed, const RandomConfigOptions& options = {});
Matrix random_matrix(uint64_t seed);

// Route with a random prefix at a random slot length of the tenant's bank
Route random_route(const Config& config, unsigned tenant, unsigned family, std::mt19937_64& rng,
                   int bank = -1);
// Key that falls under the route
Key random_key_under(const Route& route, std::mt19937_64& rng);
Key random_key(unsigned family, std::mt19937_64& rng);


// ---------------------------------------------------------------------------
// Table updates

enum class UpdateOp : unsigned { Add = 1, Delete = 2, FilterWrite = 3, EpochSwitch = 4 };

enum class UpdateStatus : unsigned {
  Ok = 0,
  Window = 1,
  FilterRegion = 2,
  Spare = 3,
  Full = 4,
  NotFound = 5,
  DrainBusy = 6,
  Config = 7,
  Opcode = 8,
  ReadResp = 9,
  WriteResp = 10,
};

enum class UpdateStep : unsigned {
  None = 0,
  Check = 1,
  PrimaryRead = 2,
  OverflowRead = 3,
  SpareWrite = 4,
  EntryWrite = 5,
  HeaderWrite = 6,
  LengthWrite = 7,
  Switch = 8,
};

const char* to_string(UpdateStatus status);
const char* to_string(UpdateStep step);

struct UpdateCommand {
  unsigned op = 0;               // UpdateOp, or any 4-bit code
  uint16_t tag = 0;
  unsigned tenant = 0;
  unsigned family = 0;
  Key prefix;                    // IPv4 prefix in bits 127:96, as a lookup key
  unsigned length = 0;
  uint32_t nexthop = 0;
  uint64_t bucket = 0;           // primary bucket index
  uint64_t spare_bucket = 0;
  bool spare_valid = false;
  uint64_t filter_data = 0;
  unsigned filter_word = 0;
  unsigned filter_bank = 0;
  bool filter_valid = false;

  Route route() const;
};

// 384-bit command TDATA as 32-bit words, word 0 holding bits 31:0
void pack_update(const UpdateCommand& command, uint32_t words[12]);
std::string to_string(const UpdateCommand& command);

struct UpdateResponse {
  uint16_t tag = 0;
  unsigned tenant = 0;
  UpdateStatus status = UpdateStatus::Ok;
  UpdateStep step = UpdateStep::None;
  unsigned reserved = 0;

  static UpdateResponse unpack(uint32_t word);
};

std::string to_string(const UpdateResponse& response);

// One AXI write of a command: bytes of the bucket under a byte mask
struct BucketWrite {
  uint64_t address = 0;
  Bucket data{};
  uint64_t strobe = 0;           // bit n enables byte n
  UpdateStep step = UpdateStep::None;
};

void apply_write(Bucket& bucket, const BucketWrite& write);

// What one command does, worked out from the tables as they stand before it
struct UpdatePlan {
  UpdateStatus status = UpdateStatus::Ok;
  std::optional<UpdateStep> step = UpdateStep::None;  // step named in the response
  std::vector<uint64_t> reads;   // bucket addresses read, in order
  std::vector<BucketWrite> writes;
  size_t writes_done = 0;        // writes that take effect, all but a failing one
  bool filter = false;           // the filter word is written
  bool flip = false;             // the active bank flips
  uint32_t check_status = 0;     // CHECK_STATUS of a switch refused by its checks
};

// Timing-dependent inputs of one command, given by the testbench
struct UpdateContext {
  int drain_busy = 0;            // the tenant's drain at the switch: 0 idle, 1 busy, -1 either
  int failing_write = -1;        // index of the write that gets SLVERR
  // An earlier failure of the tenant refuses the ADD's spare: 1 yes, 0 no,
  // -1 as the scoreboard finds it from the order of acceptance and responses
  int spare_refused = -1;
  std::vector<bool> draining;    // other tenants' drains busy at the switch
};

// Update model: the tables as a sequence of commands leaves them. It owns the
// memory image and the filter arrays, keeps a trie and a route map, and flips
// the active bank of the configuration it references.
class UpdateModel {
 public:
  explicit UpdateModel(Config& config);

  // Takes over tables built by the table builder, with the unused code in
  // the length of every free entry of the tables and overflow buckets
  void load(const TableBuilder& tables);

  UpdatePlan plan(const UpdateCommand& command, const UpdateContext& context = {}) const;
  // Applies a plan made for the command just before
  void apply(const UpdateCommand& command, const UpdatePlan& plan);
  UpdatePlan execute(const UpdateCommand& command, const UpdateContext& context = {}) {
    UpdatePlan result = plan(command, context);
    apply(command, result);
    return result;
  }

  // Entry of the route in its primary bucket or the linked overflow bucket:
  // bucket address and index, or nullopt
  std::optional<std::pair<uint64_t, unsigned>> locate(const Route& route, uint64_t primary) const;
  // The checks of a switch of the tenant to its other bank
  CheckOutcome switch_check(unsigned tenant, const std::vector<bool>& draining = {}) const;
  bool spare_allowed(unsigned tenant, uint64_t address) const;
  bool filter_word_allowed(unsigned tenant, unsigned family, unsigned bank, unsigned word) const;

  // Next hop of exactly this route, or nullopt
  std::optional<uint32_t> route(unsigned tenant, unsigned family, unsigned length,
                                const Key& prefix) const;

  Config& config() { return config_; }
  const Config& config() const { return config_; }
  MemoryImage& memory() { return memory_; }
  const MemoryImage& memory() const { return memory_; }
  FilterArrays& filters() { return filters_; }
  const FilterArrays& filters() const { return filters_; }
  const TrieSet& tries() const { return tries_; }
  size_t routes() const { return routes_.size(); }
  // CHECK_STATUS as the switches so far leave it, from zero
  uint32_t check_status() const { return check_status_; }
  // Differences between a memory and the model's image, in the fields a
  // lookup or a later command can see
  std::vector<std::string> compare(const MemoryImage& other) const;

 private:
  using RouteKey = std::tuple<unsigned, unsigned, unsigned, Key>;
  Config& config_;
  MemoryImage memory_;
  FilterArrays filters_;
  TrieSet tries_;
  std::map<RouteKey, uint32_t> routes_;
  std::map<uint64_t, unsigned> family_of_;
  uint32_t check_status_ = 0;
};

// Lookups checked beside updates. A lookup overlaps an update when it is
// accepted before the update's response and its result leaves after the
// update's command was accepted. A lookup that overlaps nothing must give
// exactly the transaction model's prediction with its reads. Otherwise, for
// every overlapping update independently, the route of each active length
// may be the one from before or after that update, and the result must be
// the longest match of one such choice in either bank when a switch of the
// tenant overlaps. A lookup that sees a DELETE also sees every earlier
// command of the tenant.
class UpdateScoreboard {
 public:
  explicit UpdateScoreboard(UpdateModel& model);

  void lookup_accepted(const LookupRequest& request);
  // Returns an empty string when the result is allowed
  std::string result(uint64_t word);
  // Responses counted before the first cycle in which the next command was
  // presented. A command taken without this counts from its handshake.
  void update_presented(uint64_t responses_before) { presented_.push_back(responses_before); }
  void update_accepted(const UpdateCommand& command);
  // Applies the oldest outstanding command with the context and compares
  // the response with the plan. Returns the messages of every mismatch.
  std::vector<std::string> update_response(uint32_t word, const UpdateContext& context = {});

  // Marks the tenant's lookups in flight as admitted with their bank, for a
  // test that has seen every one of them take a context
  void mark_admitted(unsigned tenant);
  size_t pending_lookups() const;
  size_t pending_lookups(unsigned tenant) const { return lookups_.at(tenant).size(); }
  size_t pending_updates() const { return updates_.size() - responded_; }
  uint64_t responses() const { return responded_; }
  size_t accepted() const { return updates_.size(); }
  size_t presented() const { return presented_.size(); }

  // Reads per tenant: lookups that overlap nothing and update commands
  // exactly, overlapping lookups between the bounds
  uint64_t exact_reads(unsigned tenant) const { return exact_reads_.at(tenant); }
  uint64_t low_reads(unsigned tenant) const { return low_reads_.at(tenant); }
  uint64_t high_reads(unsigned tenant) const { return high_reads_.at(tenant); }
  uint64_t overlapped() const { return overlapped_; }
  uint64_t exact() const { return exact_; }
  // Status of every responded command, by tag order of acceptance
  const std::vector<UpdatePlan>& plans() const { return plans_; }
  std::vector<UpdateContext> contexts;   // per accepted command, by sequence, filled by tests

 private:
  struct LookupState {
    LookupRequest request;
    Admission admission;
    Prediction before;
    uint64_t first_update;               // responses when accepted
    bool admitted = false;               // known to hold its bank already
    // Route of each active length of both banks when accepted
    std::map<unsigned, std::optional<uint32_t>> routes;
  };
  struct UpdateRecord {
    UpdateCommand command;
    uint64_t responded_at_present = 0;
  };
  // A result allowed only if the ADDs of one assumption fail
  struct Deferred {
    std::string message;
    std::vector<std::vector<uint64_t>> assumptions;
  };
  std::vector<std::string> resolve_deferred();
  std::vector<Deferred> deferred_;

  UpdateModel& model_;
  std::vector<std::deque<LookupState>> lookups_;
  std::vector<UpdateRecord> updates_;
  std::vector<uint64_t> presented_;
  uint64_t responded_ = 0;
  std::vector<UpdatePlan> plans_;
  std::vector<uint64_t> exact_reads_;
  std::vector<uint64_t> low_reads_;
  std::vector<uint64_t> high_reads_;
  uint64_t overlapped_ = 0;
  uint64_t exact_ = 0;
};

// Software's side: builds commands for routes against the update model's
// tables, keeps counting filters for the bank it targets and hands out spare
// overflow buckets from the tenant's window outside every table.
class UpdateSoftware {
 public:
  explicit UpdateSoftware(UpdateModel& model);

  // Counts the filter bits of every route already in the tables of the bank
  void count_existing(const std::vector<Route>& routes, unsigned bank);

  // Primary bucket index of the route in the bank
  uint64_t bucket_index(const Route& route, unsigned bank) const;
  // Filter bank, word and bit mask of the route in the bank; false when the
  // length is not a slot of the bank
  bool filter_position(const Route& route, unsigned bank, unsigned& slot, unsigned& word,
                       uint64_t& mask) const;

  // ADD with its filter word and, when the model's primary bucket is full and
  // unlinked, a spare bucket
  UpdateCommand add(const Route& route, int bank = -1);
  UpdateCommand remove(const Route& route, int bank = -1);
  UpdateCommand filter_write(unsigned tenant, unsigned family, unsigned slot, unsigned word,
                             uint64_t data);
  UpdateCommand epoch_switch(unsigned tenant);
  // Takes back the filter count of a command that failed
  void undo(const UpdateCommand& command);
  std::optional<uint64_t> allocate_spare(unsigned tenant);
  // Filter word as the counts of every command built so far leave it
  uint64_t word(unsigned slot, unsigned index) const;
  // FILTER_WRITE of every word of the family's region in the bank that the
  // counts set, to fill a fresh region before a switch
  std::vector<UpdateCommand> fill_region(unsigned tenant, unsigned family, unsigned bank);

  uint16_t next_tag = 0;

 private:
  unsigned bank_of(unsigned tenant, int bank) const;
  UpdateModel& model_;
  std::map<std::pair<unsigned, unsigned>, std::array<uint32_t, 64>> counts_;
  std::map<std::pair<unsigned, unsigned>, uint64_t> words_;
  std::map<unsigned, uint64_t> cursor_;
  std::set<uint64_t> handed_out_;
  // Filter change of each command by tag: slot, word and count delta per bit
  std::map<uint16_t, std::tuple<unsigned, unsigned, uint64_t, int>> changes_;
};

}  // namespace swl
