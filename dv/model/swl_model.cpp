// Builds, keys, hash, buckets and the transaction model
#include "swl_model.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>

namespace swl {

// Builds

const BuildParams& params(Build build) {
  static const BuildParams large{16, 32, 4096, 512, 512, 512, 1, 9, 32, 32, 12};
  static const BuildParams small{4, 16, 1024, 256, 256, 256, 2, 8, 16, 16, 10};
  static const BuildParams reduced{2, 8, 256, 128, 128, 256, 2, 7, 16, 8, 8};
  switch (build) {
    case Build::Small: return small;
    case Build::Reduced: return reduced;
    default: return large;
  }
}

// Keys

Key Key::ipv4(uint32_t address) {
  Key key;
  key.hi = static_cast<uint64_t>(address) << 32;
  return key;
}

Key Key::ipv6(uint64_t hi, uint64_t lo) {
  Key key;
  key.hi = hi;
  key.lo = lo;
  return key;
}

bool Key::bit(unsigned index) const {
  return index < 64 ? (lo >> index) & 1 : (hi >> (index - 64)) & 1;
}

void Key::set_bit(unsigned index, bool value) {
  uint64_t& word = index < 64 ? lo : hi;
  const uint64_t mask = uint64_t{1} << (index % 64);
  word = value ? (word | mask) : (word & ~mask);
}

Key Key::masked(unsigned length) const {
  Key key;
  if (length >= 128) return *this;
  if (length == 0) return key;
  if (length <= 64) {
    key.hi = length == 64 ? hi : hi & ~(~uint64_t{0} >> length);
    return key;
  }
  key.hi = hi;
  key.lo = lo & ~(~uint64_t{0} >> (length - 64));
  return key;
}

std::string to_string(const Key& key, unsigned family) {
  char text[48];
  if (family == kFamilyV4) {
    const uint32_t a = key.v4();
    std::snprintf(text, sizeof text, "%u.%u.%u.%u", a >> 24, (a >> 16) & 255, (a >> 8) & 255,
                  a & 255);
  } else {
    std::snprintf(text, sizeof text, "%016llx:%016llx", static_cast<unsigned long long>(key.hi),
                  static_cast<unsigned long long>(key.lo));
  }
  return text;
}

// Configuration

unsigned FamilyConfig::valid_slots() const {
  unsigned count = 0;
  for (uint8_t length : lengths) count += length != kLenUnused;
  return count;
}

int FamilyConfig::slot_of(unsigned length) const {
  for (unsigned slot = 0; slot < kMaxSlots; ++slot) {
    if (lengths[slot] != kLenUnused && lengths[slot] == length) return static_cast<int>(slot);
  }
  return -1;
}

Config::Config(Build b) : build(b), tenant(params(b).tenants) {}

namespace {

bool aligned(uint64_t value, unsigned log2) {
  return log2 >= 64 || (value & ((uint64_t{1} << log2) - 1)) == 0;
}

uint64_t low_mask(unsigned log2) {
  return log2 >= 64 ? ~uint64_t{0} : (uint64_t{1} << log2) - 1;
}

bool family_has_slot(const FamilyConfig& family, unsigned slots) {
  for (unsigned slot = 0; slot < slots; ++slot) {
    if (family.lengths[slot] != kLenUnused) return true;
  }
  return false;
}

}  // namespace

namespace {

using Wide = unsigned __int128;

// First and one past the last word or byte that a region, table or window covers
struct Span {
  Wide first = 0;
  Wide end = 0;
  bool overlaps(const Span& other) const { return first < other.end && other.first < end; }
};

Span region_span(const FamilyConfig& fc) {
  return {fc.region_base, Wide{fc.region_base} + (Wide{1} << fc.region_log2)};
}

Span table_span(const FamilyConfig& fc) {
  return {fc.table_base, Wide{fc.table_base} + (Wide{64} << fc.table_log2)};
}

Span window_span(const TenantConfig& tc) {
  return {tc.window_base, Wide{tc.window_base} + (Wide{1} << tc.window_log2)};
}

// Tables must lie in the window with the base bits below its size cleared,
// so that a misaligned base fails the window rule alone
Span placement_span(const TenantConfig& tc) {
  const Wide size = Wide{1} << tc.window_log2;
  const Wide first = Wide{tc.window_base} & ~(size - 1);
  return {first, first + size};
}

// Regions of the families with a valid slot in the bank
std::vector<Span> counting_regions(const Config& config, unsigned tenant, unsigned bank) {
  std::vector<Span> regions;
  for (const FamilyConfig& fc : config.tenant.at(tenant).bank.at(bank & 1).family) {
    if (family_has_slot(fc, config.p().banks)) regions.push_back(region_span(fc));
  }
  return regions;
}

bool flag(const std::vector<bool>& flags, unsigned index) { return index < flags.size() && flags[index]; }

uint32_t config_bits(const Config& config, unsigned tenant, unsigned bank, std::vector<std::string>& failures) {
  uint32_t bits = 0;
  auto fail = [&](uint32_t bit, const std::string& what) {
    bits |= bit;
    failures.push_back(what);
  };
  const BuildParams& p = config.p();
  const TenantConfig& tc = config.tenant.at(tenant);
  const BankConfig& bc = tc.bank.at(bank);

  // Window
  if (tc.window_log2 < 6 || tc.window_log2 > 40) {
    fail(kCheckWindow, "window log2 outside 6 to 40");
  } else if (!aligned(tc.window_base, tc.window_log2)) {
    fail(kCheckWindow, "window base not aligned to its size");
  }
  const Span window = placement_span(tc);

  // Families
  bool has_slot[2] = {false, false};
  for (unsigned f = 0; f < 2; ++f) {
    const FamilyConfig& fc = bc.family[f];
    const std::string name = f == kFamilyV4 ? "IPv4" : "IPv6";
    const unsigned max_length = f == kFamilyV4 ? 32 : 128;
    bool seen_unused = false;
    int previous = -1;
    for (unsigned slot = 0; slot < p.banks; ++slot) {
      const unsigned length = fc.lengths[slot];
      if (length == kLenUnused) {
        seen_unused = true;
        continue;
      }
      if (seen_unused) fail(kCheckLengths, name + " valid slot after an unused slot");
      if (previous >= 0 && length >= static_cast<unsigned>(previous)) {
        fail(kCheckLengths, name + " lengths not strictly decreasing");
      }
      if (length > max_length) fail(kCheckLengths, name + " length too long");
      previous = static_cast<int>(length);
    }
    has_slot[f] = family_has_slot(fc, p.banks);
    if (!has_slot[f]) continue;

    if (fc.region_log2 > p.bank_words_log2) {
      fail(kCheckRegion, name + " region larger than the bank");
    } else {
      if (!aligned(fc.region_base, fc.region_log2)) fail(kCheckRegion, name + " region base not aligned");
      if (region_span(fc).end > p.bank_words) fail(kCheckRegion, name + " region ends outside the bank");
    }

    if (fc.table_log2 > 34) {
      fail(kCheckTable, name + " table log2 above 34");
    } else {
      if (!aligned(fc.table_base, fc.table_log2 + 6)) fail(kCheckTable, name + " table base not aligned");
      const Span table = table_span(fc);
      if (table.first < window.first || table.end > window.end) fail(kCheckTable, name + " table outside the window");
    }
  }

  // The two families of the bank
  if (has_slot[0] && has_slot[1]) {
    if (region_span(bc.family[0]).overlaps(region_span(bc.family[1]))) {
      fail(kCheckFamilyOverlap, "IPv4 and IPv6 regions overlap");
    }
    if (table_span(bc.family[0]).overlaps(table_span(bc.family[1]))) {
      fail(kCheckFamilyOverlap, "IPv4 and IPv6 tables overlap");
    }
  }

  if (bc.budget < 1 || bc.budget > p.budget_max) fail(kCheckBudget, "budget outside 1 to B_MAX");
  return bits;
}

// Counting regions of the bank against the regions other tenants claim
void tenant_regions(const Config& config, unsigned tenant, unsigned bank, const std::vector<bool>& draining,
                    uint32_t& bits, int& other, std::vector<std::string>& failures) {
  const std::vector<Span> own = counting_regions(config, tenant, bank);
  for (unsigned u = 0; u < config.p().tenants; ++u) {
    if (u == tenant) continue;
    const TenantConfig& uc = config.tenant[u];
    std::vector<Span> claimed;
    if (uc.enable) claimed = counting_regions(config, u, uc.active_bank);
    if (flag(draining, u)) {
      for (const Span& span : counting_regions(config, u, uc.active_bank ^ 1)) claimed.push_back(span);
    }
    bool hit = false;
    for (const Span& a : own) {
      for (const Span& b : claimed) hit |= a.overlaps(b);
    }
    if (!hit) continue;
    bits |= kCheckTenantRegion;
    if (other < 0) other = static_cast<int>(u);
    failures.push_back("region claimed by tenant " + std::to_string(u));
  }
}

uint32_t status_word(uint32_t bits, unsigned tenant, int other) {
  return bits | ((tenant & 0xF) << kCheckTenantShift) | (other > 0 ? (static_cast<uint32_t>(other) & 0xF) << kCheckOtherShift : 0);
}

}  // namespace

std::vector<std::string> check_bank(const Config& config, unsigned tenant, unsigned bank) {
  std::vector<std::string> failures;
  config_bits(config, tenant, bank, failures);
  return failures;
}

bool bank_passes(const Config& config, unsigned tenant, unsigned bank) {
  return check_bank(config, tenant, bank).empty();
}

CheckOutcome enable_checks(const Config& config, unsigned tenant, unsigned bank, const std::vector<bool>& draining,
                           const std::vector<bool>& commanding) {
  CheckOutcome outcome;
  uint32_t bits = config_bits(config, tenant, bank, outcome.failures);
  int other = -1;

  // Windows held by other tenants
  const Span window = window_span(config.tenant.at(tenant));
  for (unsigned u = 0; u < config.p().tenants; ++u) {
    const TenantConfig& uc = config.tenant[u];
    if (u == tenant || !(uc.enable || flag(commanding, u))) continue;
    if (!window.overlaps(window_span(uc))) continue;
    bits |= kCheckTenantWindow;
    if (other < 0) other = static_cast<int>(u);
    outcome.failures.push_back("window held by tenant " + std::to_string(u));
  }

  int region_other = -1;
  tenant_regions(config, tenant, bank, draining, bits, region_other, outcome.failures);
  if (region_other >= 0 && (other < 0 || region_other < other)) other = region_other;
  outcome.status = outcome.passed() ? 0 : status_word(bits, tenant, other);
  return outcome;
}

CheckOutcome switch_checks(const Config& config, unsigned tenant, const std::vector<bool>& draining) {
  CheckOutcome outcome;
  const TenantConfig& tc = config.tenant.at(tenant);
  const unsigned active = tc.active_bank & 1;
  const unsigned slots = config.p().banks;
  uint32_t bits = config_bits(config, tenant, active ^ 1, outcome.failures);

  // Shadow regions against the active ones
  for (unsigned f = 0; f < 2; ++f) {
    const std::string name = f == kFamilyV4 ? "IPv4" : "IPv6";
    const FamilyConfig& shadow = tc.bank[active ^ 1].family[f];
    if (!family_has_slot(shadow, slots)) continue;
    const FamilyConfig& same = tc.bank[active].family[f];
    if (family_has_slot(same, slots) && region_span(shadow).overlaps(region_span(same))) {
      bool renumbered = false;
      for (unsigned slot = 0; slot < slots; ++slot) renumbered |= shadow.lengths[slot] != same.lengths[slot];
      if (renumbered) {
        bits |= kCheckShadowLengths;
        outcome.failures.push_back(name + " lengths renumbered in a region that overlaps the active one");
      }
    }
    const FamilyConfig& cross = tc.bank[active].family[f ^ 1];
    if (family_has_slot(cross, slots) && region_span(shadow).overlaps(region_span(cross))) {
      bits |= kCheckCrossFamily;
      outcome.failures.push_back(name + " shadow region overlaps the active region of the other family");
    }
  }

  int other = -1;
  tenant_regions(config, tenant, active ^ 1, draining, bits, other, outcome.failures);
  outcome.status = outcome.passed() ? 0 : status_word(bits | kCheckSwitch, tenant, other);
  return outcome;
}

bool word_of_other_tenant(const Config& config, unsigned tenant, unsigned word) {
  for (unsigned u = 0; u < config.p().tenants; ++u) {
    if (u == tenant) continue;
    for (unsigned bank = 0; bank < 2; ++bank) {
      for (const Span& span : counting_regions(config, u, bank)) {
        if (word >= span.first && word < span.end) return true;
      }
    }
  }
  return false;
}

std::string check_status_string(uint32_t status) {
  static const char* const kNames[] = {"WINDOW", "LENGTHS", "REGION", "TABLE", "FAMILY_OVERLAP",
                                       "BUDGET", "SHADOW_LENGTHS", "CROSS_FAMILY", "TENANT_REGION",
                                       "TENANT_WINDOW"};
  std::string text;
  for (unsigned bit = 0; bit < 10; ++bit) {
    if ((status >> bit) & 1) text += std::string(text.empty() ? "" : " ") + kNames[bit];
  }
  if (status & kCheckSwitch) text += " SWITCH";
  char tail[48];
  std::snprintf(tail, sizeof tail, " tenant %u other %u (0x%08x)", (status >> kCheckTenantShift) & 0xF,
                (status >> kCheckOtherShift) & 0xF, status);
  return (text.empty() ? "none" : text) + tail;
}

// Hash

HashInput hash_input(const Key& key, unsigned length, unsigned family) {
  const Key masked = key.masked(length);
  HashInput x;
  x.words[0] = (family & 1) | (static_cast<uint64_t>(length & 0xFF) << 1) | (masked.lo << 9);
  x.words[1] = (masked.lo >> 55) | (masked.hi << 9);
  x.words[2] = masked.hi >> 55;
  return x;
}

uint64_t h3(const Matrix& matrix, const HashInput& x) {
  uint64_t hash = 0;
  for (unsigned i = 0; i < kMatrixRows; ++i) {
    if (x.bit(i)) hash ^= matrix[i];
  }
  return hash;
}

uint64_t lpm_hash(const Matrix& matrix, const Key& key, unsigned length, unsigned family,
                  uint64_t salt) {
  return h3(matrix, hash_input(key, length, family)) ^ salt;
}

uint64_t FilterProbe::mask() const {
  uint64_t m = 0;
  for (unsigned b : bits) m |= uint64_t{1} << b;
  return m;
}

FilterProbe filter_probe(uint64_t hash, const FamilyConfig& family) {
  FilterProbe probe;
  probe.word = family.region_base | static_cast<uint32_t>(hash & 0xFFF & low_mask(family.region_log2));
  probe.bits = {static_cast<unsigned>((hash >> 12) & 63), static_cast<unsigned>((hash >> 18) & 63),
                static_cast<unsigned>((hash >> 24) & 63)};
  return probe;
}

uint64_t bucket_address(uint64_t hash, const FamilyConfig& family) {
  const uint64_t index = (hash >> 30) & low_mask(family.table_log2);
  return (family.table_base | (index << 6)) & ((uint64_t{1} << 40) - 1);
}

// Buckets

namespace {

uint64_t get_le(const Bucket& bucket, unsigned offset, unsigned bytes) {
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; ++i) value |= static_cast<uint64_t>(bucket[offset + i]) << (8 * i);
  return value;
}

void put_le(Bucket& bucket, unsigned offset, unsigned bytes, uint64_t value) {
  for (unsigned i = 0; i < bytes; ++i) bucket[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

}  // namespace

unsigned entries_per_bucket(unsigned family) { return family == kFamilyV4 ? 4 : 2; }

unsigned entry_offset(unsigned family, unsigned index) {
  return family == kFamilyV4 ? 8 + 12 * index : 8 + 24 * index;
}

BucketHeader get_header(const Bucket& bucket) {
  const uint64_t word = get_le(bucket, 0, 8);
  BucketHeader header;
  header.entry_valid = word & 0xF;
  header.overflow_valid = (word >> 4) & 1;
  header.overflow_ptr = (word >> 5) & low_mask(34);
  return header;
}

void set_header(Bucket& bucket, const BucketHeader& header) {
  const uint64_t word = (header.entry_valid & 0xFu) |
                        (static_cast<uint64_t>(header.overflow_valid) << 4) |
                        ((header.overflow_ptr & low_mask(34)) << 5);
  put_le(bucket, 0, 8, word);
}

Entry get_entry(const Bucket& bucket, unsigned family, unsigned index) {
  const unsigned offset = entry_offset(family, index);
  Entry entry;
  if (family == kFamilyV4) {
    entry.prefix = Key::ipv4(static_cast<uint32_t>(get_le(bucket, offset, 4)));
    entry.length = bucket[offset + 4];
    entry.tenant = bucket[offset + 5] & 0xF;
    entry.nexthop = static_cast<uint32_t>(get_le(bucket, offset + 9, 3));
  } else {
    entry.prefix = Key::ipv6(get_le(bucket, offset + 8, 8), get_le(bucket, offset, 8));
    entry.length = bucket[offset + 16];
    entry.tenant = bucket[offset + 17] & 0xF;
    entry.nexthop = static_cast<uint32_t>(get_le(bucket, offset + 21, 3));
  }
  return entry;
}

void set_entry(Bucket& bucket, unsigned family, unsigned index, const Entry& entry) {
  const unsigned offset = entry_offset(family, index);
  const unsigned size = family == kFamilyV4 ? 12 : 24;
  std::fill(bucket.begin() + offset, bucket.begin() + offset + size, 0);
  if (family == kFamilyV4) {
    put_le(bucket, offset, 4, entry.prefix.v4());
    bucket[offset + 4] = entry.length;
    bucket[offset + 5] = entry.tenant & 0xF;
    put_le(bucket, offset + 9, 3, entry.nexthop & 0xFFFFFF);
  } else {
    put_le(bucket, offset, 8, entry.prefix.lo);
    put_le(bucket, offset + 8, 8, entry.prefix.hi);
    bucket[offset + 16] = entry.length;
    bucket[offset + 17] = entry.tenant & 0xF;
    put_le(bucket, offset + 21, 3, entry.nexthop & 0xFFFFFF);
  }
}

void bucket_beat_words(const Bucket& bucket, unsigned beat, unsigned beats, uint32_t* words) {
  const unsigned beat_bytes = kBucketBytes / beats;
  const unsigned base = beat * beat_bytes;
  for (unsigned i = 0; i < beat_bytes / 4; ++i) {
    words[i] = static_cast<uint32_t>(get_le(bucket, base + 4 * i, 4));
  }
}

// Memory image

Bucket MemoryImage::read(uint64_t address) const {
  auto it = buckets_.find(address);
  if (it == buckets_.end()) return Bucket{};
  return it->second;
}

Bucket& MemoryImage::at(uint64_t address) {
  auto it = buckets_.find(address);
  if (it == buckets_.end()) it = buckets_.emplace(address, Bucket{}).first;
  return it->second;
}

void MemoryImage::mark_error(uint64_t address, unsigned beat_mask) {
  if (beat_mask == 0) {
    errors_.erase(address);
  } else {
    errors_[address] = beat_mask;
  }
}

unsigned MemoryImage::error_beats(uint64_t address) const {
  auto it = errors_.find(address);
  return it == errors_.end() ? 0 : it->second;
}

bool MemoryImage::read_fails(uint64_t address, unsigned beats) const {
  const unsigned beat_mask = beats >= 32 ? ~0u : (1u << beats) - 1;
  return (error_beats(address) & beat_mask) != 0;
}

// Filter arrays

FilterArrays::FilterArrays(Build build)
    : banks_(params(build).banks),
      words_(params(build).bank_words),
      data_(static_cast<size_t>(banks_) * words_, 0) {}

uint64_t FilterArrays::word(unsigned bank, unsigned index) const {
  if (bank >= banks_ || index >= words_) return 0;
  return data_[static_cast<size_t>(bank) * words_ + index];
}

void FilterArrays::set_word(unsigned bank, unsigned index, uint64_t value) {
  data_.at(static_cast<size_t>(bank) * words_ + index) = value;
}

void FilterArrays::set_bits(unsigned bank, unsigned index, uint64_t mask) {
  data_.at(static_cast<size_t>(bank) * words_ + index) |= mask;
}

std::vector<std::pair<unsigned, unsigned>> FilterArrays::nonzero_words() const {
  std::vector<std::pair<unsigned, unsigned>> list;
  for (unsigned bank = 0; bank < banks_; ++bank) {
    for (unsigned index = 0; index < words_; ++index) {
      if (word(bank, index) != 0) list.emplace_back(bank, index);
    }
  }
  return list;
}

// Results

const char* to_string(Status status) {
  switch (status) {
    case Status::Hit: return "HIT";
    case Status::Default: return "DEFAULT";
    case Status::Miss: return "MISS";
    case Status::Error: return "ERROR";
  }
  return "?";
}

void pack_request(const LookupRequest& request, uint32_t words[5]) {
  words[0] = static_cast<uint32_t>(request.key.lo);
  words[1] = static_cast<uint32_t>(request.key.lo >> 32);
  words[2] = static_cast<uint32_t>(request.key.hi);
  words[3] = static_cast<uint32_t>(request.key.hi >> 32);
  words[4] = request.tag | ((request.tenant & 0xFu) << 16) | ((request.family & 1u) << 20);
}

uint64_t Result::pack() const {
  return static_cast<uint64_t>(tag) | (static_cast<uint64_t>(tenant & 0xF) << 16) |
         (static_cast<uint64_t>(family & 1) << 20) |
         (static_cast<uint64_t>(static_cast<unsigned>(status) & 3) << 21) |
         (static_cast<uint64_t>(length & 0xFF) << 23) |
         (static_cast<uint64_t>(nexthop & 0xFFFFFF) << 31);
}

Result Result::unpack(uint64_t word) {
  Result result;
  result.tag = word & 0xFFFF;
  result.tenant = (word >> 16) & 0xF;
  result.family = (word >> 20) & 1;
  result.status = static_cast<Status>((word >> 21) & 3);
  result.length = (word >> 23) & 0xFF;
  result.nexthop = (word >> 31) & 0xFFFFFF;
  return result;
}

std::string to_string(const Result& result) {
  char text[96];
  std::snprintf(text, sizeof text, "tenant %u tag 0x%04x family %u %s length %u nexthop 0x%06x",
                result.tenant, result.tag, result.family, to_string(result.status), result.length,
                result.nexthop);
  return text;
}

// Transaction model

Admission admission_of(const Config& config, unsigned tenant) {
  Admission admission;
  if (tenant >= config.tenant.size()) return admission;
  admission.enabled = config.enable && config.tenant[tenant].enable;
  admission.bank = config.tenant[tenant].active_bank & 1;
  return admission;
}

namespace {

struct BucketMatch {
  bool found = false;
  Match match{};
};

// Lowest valid entry that matches the tenant, length and masked key
BucketMatch match_bucket(const Bucket& bucket, unsigned family, unsigned tenant, unsigned length,
                         const Key& masked_key) {
  BucketMatch result;
  const BucketHeader header = get_header(bucket);
  for (unsigned index = 0; index < entries_per_bucket(family); ++index) {
    if (!((header.entry_valid >> index) & 1)) continue;
    const Entry entry = get_entry(bucket, family, index);
    if (entry.tenant != (tenant & 0xF) || entry.length != length) continue;
    const bool prefix_equal = family == kFamilyV4 ? entry.prefix.v4() == masked_key.v4()
                                                  : entry.prefix == masked_key;
    if (!prefix_equal) continue;
    result.found = true;
    result.match = {entry.length, entry.nexthop};
    return result;
  }
  return result;
}

bool in_window(const TenantConfig& tc, uint64_t address) {
  if (tc.window_log2 >= 40) return (address >> 40) == 0 && tc.window_base == 0;
  return (address & ~low_mask(tc.window_log2)) == tc.window_base;
}

}  // namespace

int tenant_of_address(const Config& config, uint64_t address) {
  for (size_t t = 0; t < config.tenant.size(); ++t) {
    const TenantConfig& tc = config.tenant[t];
    if (tc.window_log2 >= 6 && tc.window_log2 <= 40 && in_window(tc, address)) return static_cast<int>(t);
  }
  return -1;
}

Prediction predict(const Config& config, const FilterArrays& filters, const MemoryImage& memory,
                   const LookupRequest& request, const Admission& admission) {
  const BuildParams& p = config.p();
  Prediction prediction;
  prediction.result.tag = request.tag;
  prediction.result.tenant = request.tenant;
  prediction.result.family = request.family & 1;

  if (request.tenant >= p.tenants) {
    prediction.dropped = true;
    prediction.err_causes = prediction.decisive_err_causes = kErrBadTenant;
    return prediction;
  }
  if (!admission.enabled) {
    prediction.result.status = Status::Error;
    return prediction;
  }

  const unsigned family = request.family & 1;
  const TenantConfig& tc = config.tenant[request.tenant];
  const BankConfig& bc = tc.bank[admission.bank & 1];
  const FamilyConfig& fc = bc.family[family];

  // Candidates
  for (unsigned slot = 0; slot < p.banks; ++slot) {
    const unsigned length = fc.lengths[slot];
    if (length == kLenUnused) continue;
    const uint64_t hash = lpm_hash(config.matrix, request.key, length, family, fc.salt);
    const FilterProbe probe = filter_probe(hash, fc);
    const uint64_t word = filters.word(slot, probe.word);
    if ((word & probe.mask()) != probe.mask()) continue;
    Candidate candidate{};
    candidate.slot = slot;
    candidate.length = length;
    candidate.hash = hash;
    candidate.address = bucket_address(hash, fc);
    candidate.probed = false;
    candidate.outcome = Outcome::Miss;
    prediction.candidates.push_back(candidate);
  }

  // Rounds of budget candidates
  const size_t budget = std::max<uint32_t>(bc.budget, 1);
  const unsigned beats = p.beats_per_bucket;
  int decided = -1;
  for (size_t first = 0; first < prediction.candidates.size(); first += budget) {
    const size_t last = std::min(first + budget, prediction.candidates.size());
    const unsigned round = prediction.rounds++;
    std::vector<BucketRead> overflow_reads;
    bool all_missed = true;

    for (size_t i = first; i < last; ++i) {
      Candidate& candidate = prediction.candidates[i];
      candidate.probed = true;
      const Key masked_key = request.key.masked(candidate.length);
      const bool primary_error = memory.read_fails(candidate.address, beats);
      prediction.reads.push_back(
          {candidate.address, false, candidate.slot, candidate.length, round, primary_error});
      if (primary_error) {
        candidate.outcome = Outcome::Error;
        candidate.cause = kErrReadResp;
      } else {
        const Bucket bucket = memory.read(candidate.address);
        const BucketMatch primary =
            match_bucket(bucket, family, request.tenant, candidate.length, masked_key);
        const BucketHeader header = get_header(bucket);
        if (primary.found) {
          candidate.outcome = Outcome::Hit;
          candidate.match = primary.match;
        } else if (header.overflow_valid) {
          const uint64_t address = header.overflow_ptr << 6;
          if (!in_window(tc, address)) {
            candidate.outcome = Outcome::Error;
            candidate.cause = kErrOverflowWindow;
          } else {
            const bool overflow_error = memory.read_fails(address, beats);
            overflow_reads.push_back(
                {address, true, candidate.slot, candidate.length, round, overflow_error});
            if (overflow_error) {
              candidate.outcome = Outcome::Error;
              candidate.cause = kErrReadResp;
            } else {
              const BucketMatch second = match_bucket(memory.read(address), family,
                                                      request.tenant, candidate.length, masked_key);
              if (second.found) {
                candidate.outcome = Outcome::Hit;
                candidate.match = second.match;
              }
            }
          }
        }
      }
      prediction.err_causes |= candidate.cause;
      if (candidate.outcome != Outcome::Miss) all_missed = false;
    }
    prediction.reads.insert(prediction.reads.end(), overflow_reads.begin(), overflow_reads.end());

    if (!all_missed) {
      for (size_t i = first; i < last; ++i) {
        if (prediction.candidates[i].outcome != Outcome::Miss) {
          decided = static_cast<int>(i);
          break;
        }
      }
      break;
    }
  }

  // Decision
  Result& result = prediction.result;
  if (decided >= 0) {
    const Candidate& candidate = prediction.candidates[decided];
    if (candidate.outcome == Outcome::Hit) {
      result.status = Status::Hit;
      result.length = candidate.match.length;
      result.nexthop = candidate.match.nexthop;
    } else {
      result.status = Status::Error;
    }
  } else if (fc.default_valid) {
    result.status = Status::Default;
    result.nexthop = fc.default_nexthop & 0xFFFFFF;
  } else {
    result.status = Status::Miss;
  }

  // Error causes of the candidates up to the deciding one
  const size_t limit = decided >= 0 ? static_cast<size_t>(decided) + 1 : prediction.candidates.size();
  for (size_t i = 0; i < limit; ++i) prediction.decisive_err_causes |= prediction.candidates[i].cause;
  return prediction;
}

Prediction predict(const Config& config, const FilterArrays& filters, const MemoryImage& memory,
                   const LookupRequest& request) {
  return predict(config, filters, memory, request, admission_of(config, request.tenant));
}

unsigned false_positive_reads(const Prediction& prediction) {
  std::set<unsigned> missed;
  for (const Candidate& candidate : prediction.candidates) {
    if (candidate.probed && candidate.outcome == Outcome::Miss) missed.insert(candidate.slot);
  }
  unsigned count = 0;
  for (const BucketRead& read : prediction.reads) count += missed.count(read.slot) ? 1 : 0;
  return count;
}

std::string check_against_trie(const Config& config, const TrieSet& tries,
                               const LookupRequest& request, const Admission& admission,
                               const Prediction& prediction) {
  if (prediction.dropped) return "";
  const Result& result = prediction.result;
  if (!admission.enabled) {
    return result.status == Status::Error ? "" : "disabled lookup not ERROR: " + to_string(result);
  }
  if (result.status == Status::Error) {
    return prediction.err_causes != 0 ? "" : "ERROR without a read or window error";
  }

  const unsigned family = request.family & 1;
  const FamilyConfig& fc = config.tenant.at(request.tenant).bank[admission.bank & 1].family[family];
  std::array<bool, 129> allowed{};
  for (unsigned slot = 0; slot < config.p().banks; ++slot) {
    if (fc.lengths[slot] <= 128) allowed[fc.lengths[slot]] = true;
  }
  const std::optional<Match> match = tries.at(request.tenant, family).lookup(request.key, family, &allowed);

  Result expected = result;
  if (match) {
    expected.status = Status::Hit;
    expected.length = match->length;
    expected.nexthop = match->nexthop;
  } else {
    expected.status = fc.default_valid ? Status::Default : Status::Miss;
    expected.length = 0;
    expected.nexthop = fc.default_valid ? fc.default_nexthop & 0xFFFFFF : 0;
  }
  if (expected == result) return "";
  return "key " + to_string(request.key, family) + ": model " + to_string(result) + ", trie " +
         to_string(expected);
}

// Scoreboard

Scoreboard::Scoreboard(unsigned tenants)
    : queues_(tenants), heads_(tenants, 0), reads_(tenants, 0), statistics_(tenants) {}

void Scoreboard::expect(const Prediction& prediction) {
  if (prediction.dropped) return;
  const unsigned tenant = prediction.result.tenant;
  queues_.at(tenant).push_back(prediction.result);
  reads_.at(tenant) += prediction.reads.size();
  TenantStatistics& statistics = statistics_.at(tenant);
  statistics.lookups++;
  statistics.reads += prediction.reads.size();
  statistics.fp_reads += false_positive_reads(prediction);
}

std::string Scoreboard::check(uint64_t result_word) {
  ++checked_;
  const Result got = Result::unpack(result_word);
  std::string message;
  if (got.tenant >= queues_.size()) {
    message = "result for tenant " + std::to_string(got.tenant) + " of no lookup";
  } else if (heads_[got.tenant] >= queues_[got.tenant].size()) {
    message = "unexpected result: " + to_string(got);
  } else {
    const Result want = queues_[got.tenant][heads_[got.tenant]++];
    if (want.pack() != result_word) {
      message = "result " + to_string(got) + ", expected " + to_string(want);
      if ((result_word >> 55) != 0) message += ", reserved bits set";
    }
    // Drop consumed entries now and then to keep the queues short
    std::vector<Result>& queue = queues_[got.tenant];
    size_t& head = heads_[got.tenant];
    if (head > 4096 && head * 2 > queue.size()) {
      queue.erase(queue.begin(), queue.begin() + static_cast<std::ptrdiff_t>(head));
      head = 0;
    }
  }
  if (!message.empty()) ++errors_;
  return message;
}

size_t Scoreboard::pending() const {
  size_t total = 0;
  for (size_t t = 0; t < queues_.size(); ++t) total += queues_[t].size() - heads_[t];
  return total;
}

uint64_t Scoreboard::expected_reads() const {
  uint64_t total = 0;
  for (uint64_t reads : reads_) total += reads;
  return total;
}

// Random stimulus

Matrix random_matrix(uint64_t seed) {
  std::mt19937_64 rng(seed);
  Matrix matrix;
  for (uint64_t& row : matrix) row = rng();
  return matrix;
}

namespace {

std::array<uint8_t, kMaxSlots> random_lengths(unsigned count, unsigned max_length, unsigned slots,
                                              std::mt19937_64& rng) {
  std::vector<unsigned> pool;
  for (unsigned length = 0; length <= max_length; ++length) pool.push_back(length);
  std::shuffle(pool.begin(), pool.end(), rng);
  count = std::min({count, slots, max_length + 1});
  std::vector<unsigned> chosen(pool.begin(), pool.begin() + count);

  // Give the extremes a fair chance
  if (count >= 2 && rng() % 2 && std::find(chosen.begin(), chosen.end(), max_length) == chosen.end()) {
    chosen[0] = max_length;
  }
  if (count >= 2 && rng() % 2 && std::find(chosen.begin(), chosen.end(), 0u) == chosen.end()) {
    chosen[1] = 0;
  }
  std::sort(chosen.rbegin(), chosen.rend());

  std::array<uint8_t, kMaxSlots> lengths;
  lengths.fill(kLenUnused);
  for (unsigned i = 0; i < count; ++i) lengths[i] = static_cast<uint8_t>(chosen[i]);
  return lengths;
}

unsigned log2_floor(unsigned value) {
  unsigned log2 = 0;
  while ((2u << log2) <= value) ++log2;
  return log2;
}

}  // namespace

Config random_config(Build build, uint64_t seed, const RandomConfigOptions& options) {
  std::mt19937_64 rng(seed);
  const BuildParams& p = params(build);
  Config config(build);
  config.matrix = random_matrix(rng());
  config.enable = options.enable;

  const unsigned region_log2 = p.bank_words_log2 - log2_floor(2 * p.tenants);
  for (unsigned t = 0; t < p.tenants; ++t) {
    TenantConfig& tc = config.tenant[t];
    tc.enable = options.enable;
    tc.weight = 1;
    tc.guarantee = p.contexts / p.tenants / 2;
    tc.shared_max = p.contexts;
    tc.window_base = static_cast<uint64_t>(t) << 32;
    tc.window_log2 = 32;

    BankConfig bank;
    bank.budget = options.budget ? options.budget : 1 + static_cast<uint32_t>(rng() % p.budget_max);
    for (unsigned f = 0; f < 2; ++f) {
      FamilyConfig& fc = bank.family[f];
      const unsigned count = f == kFamilyV4 ? options.v4_slots : options.v6_slots;
      fc.lengths = random_lengths(count, f == kFamilyV4 ? 32 : 128, p.banks, rng);
      fc.region_log2 = region_log2;
      fc.region_base = (2 * t + f) << region_log2;
      fc.table_log2 = options.table_log2;
      fc.table_base = tc.window_base + (static_cast<uint64_t>(f) << (options.table_log2 + 6));
      fc.salt = rng();
      fc.default_valid = options.defaults && rng() % 2;
      fc.default_nexthop = fc.default_valid ? rng() & 0xFFFFFF : 0;
    }
    tc.bank[0] = bank;
    tc.bank[1] = bank;
  }
  return config;
}

Key random_key(unsigned family, std::mt19937_64& rng) {
  if (family == kFamilyV4) return Key::ipv4(static_cast<uint32_t>(rng()));
  const uint64_t hi = rng();
  return Key::ipv6(hi, rng());
}

Route random_route(const Config& config, unsigned tenant, unsigned family, std::mt19937_64& rng,
                   int bank) {
  const TenantConfig& tc = config.tenant.at(tenant);
  const FamilyConfig& fc = tc.bank[bank < 0 ? tc.active_bank : static_cast<unsigned>(bank)].family[family];
  std::vector<unsigned> lengths;
  for (unsigned slot = 0; slot < config.p().banks; ++slot) {
    if (fc.lengths[slot] != kLenUnused) lengths.push_back(fc.lengths[slot]);
  }
  Route route;
  route.tenant = tenant;
  route.family = family;
  route.length = lengths.empty() ? 0 : lengths[rng() % lengths.size()];
  route.prefix = random_key(family, rng).masked(route.length);
  route.nexthop = rng() & 0xFFFFFF;
  return route;
}

Key random_key_under(const Route& route, std::mt19937_64& rng) {
  const Key noise = random_key(route.family, rng);
  Key key = route.prefix.masked(route.length);
  for (unsigned i = 0; i < 128; ++i) {
    if (i < 128 - route.length) key.set_bit(i, noise.bit(i));
  }
  return key;
}

}  // namespace swl
