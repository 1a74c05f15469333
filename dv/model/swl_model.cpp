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
  static const BuildParams reduced{2, 8, 256, 128, 128, 256, 2, 7, 16, 4, 8};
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

std::vector<std::string> check_bank(const Config& config, unsigned tenant, unsigned bank) {
  std::vector<std::string> failures;
  const BuildParams& p = config.p();
  const TenantConfig& tc = config.tenant.at(tenant);
  const BankConfig& bc = tc.bank.at(bank);

  // Window
  const bool window_ok = tc.window_log2 >= 6 && tc.window_log2 <= 40;
  if (!window_ok) failures.push_back("window log2 outside 6 to 40");
  if (window_ok && !aligned(tc.window_base, tc.window_log2)) {
    failures.push_back("window base not aligned to its size");
  }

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
      if (seen_unused) failures.push_back(name + " valid slot after an unused slot");
      if (previous >= 0 && length >= static_cast<unsigned>(previous)) {
        failures.push_back(name + " lengths not strictly decreasing");
      }
      if (length > max_length) failures.push_back(name + " length too long");
      previous = static_cast<int>(length);
    }
    has_slot[f] = family_has_slot(fc, p.banks);
    if (!has_slot[f]) continue;

    if (fc.region_log2 > p.bank_words_log2) {
      failures.push_back(name + " region larger than the bank");
    } else {
      if (!aligned(fc.region_base, fc.region_log2)) {
        failures.push_back(name + " region base not aligned");
      }
      if (fc.region_base + (uint64_t{1} << fc.region_log2) > p.bank_words) {
        failures.push_back(name + " region ends outside the bank");
      }
    }

    if (fc.table_log2 > 34) {
      failures.push_back(name + " table log2 above 34");
    } else {
      const unsigned table_bytes_log2 = fc.table_log2 + 6;
      if (!aligned(fc.table_base, table_bytes_log2)) {
        failures.push_back(name + " table base not aligned");
      }
      const uint64_t table_end = fc.table_base + (uint64_t{1} << table_bytes_log2);
      const uint64_t window_end = tc.window_base + (uint64_t{1} << std::min(tc.window_log2, 63u));
      if (!window_ok || fc.table_base < tc.window_base || table_end > window_end) {
        failures.push_back(name + " table outside the window");
      }
    }
  }

  // Regions of the two families
  if (has_slot[0] && has_slot[1]) {
    const FamilyConfig& a = bc.family[0];
    const FamilyConfig& b = bc.family[1];
    const uint64_t a_end = a.region_base + (uint64_t{1} << std::min(a.region_log2, 63u));
    const uint64_t b_end = b.region_base + (uint64_t{1} << std::min(b.region_log2, 63u));
    if (a.region_base < b_end && b.region_base < a_end) {
      failures.push_back("IPv4 and IPv6 regions overlap");
    }
  }

  if (bc.budget < 1 || bc.budget > p.budget_max) failures.push_back("budget outside 1 to B_MAX");
  return failures;
}

bool bank_passes(const Config& config, unsigned tenant, unsigned bank) {
  return check_bank(config, tenant, bank).empty();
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
