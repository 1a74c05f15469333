// Table builder and the binary trie
#include "swl_model.h"

namespace swl {

const char* to_string(AddStatus status) {
  switch (status) {
    case AddStatus::Added: return "added";
    case AddStatus::AddedOverflow: return "added in overflow";
    case AddStatus::Replaced: return "replaced";
    case AddStatus::LengthInactive: return "length inactive";
    case AddStatus::NeedsSecondHop: return "needs a second hop";
    case AddStatus::WindowFull: return "window full";
    case AddStatus::FamilyConflict: return "family conflict";
  }
  return "?";
}

// Table builder

TableBuilder::TableBuilder(const Config& config) : config_(config), filters_(config.build) {}

unsigned TableBuilder::bank_of(unsigned tenant, int bank) const {
  return bank < 0 ? config_.tenant.at(tenant).active_bank & 1 : static_cast<unsigned>(bank) & 1;
}

uint64_t TableBuilder::primary_address(const Route& route, int bank) const {
  const FamilyConfig& fc =
      config_.tenant.at(route.tenant).bank[bank_of(route.tenant, bank)].family[route.family & 1];
  const uint64_t hash =
      lpm_hash(config_.matrix, route.prefix, route.length, route.family & 1, fc.salt);
  return bucket_address(hash, fc);
}

void TableBuilder::count_bits(unsigned slot, const FilterProbe& probe, int delta) {
  std::array<uint32_t, 64>& counts = counts_[{slot, probe.word}];
  for (unsigned b : probe.bits) {
    const uint64_t mask = uint64_t{1} << b;
    if (delta > 0) {
      if (counts[b]++ == 0) filters_.set_bits(slot, probe.word, mask);
    } else if (counts[b] > 0 && --counts[b] == 0) {
      filters_.set_word(slot, probe.word, filters_.word(slot, probe.word) & ~mask);
    }
  }
}

namespace {

// Entry of the bucket that holds this route, or -1
int find_entry(const Bucket& bucket, const Route& route) {
  const BucketHeader header = get_header(bucket);
  for (unsigned index = 0; index < entries_per_bucket(route.family); ++index) {
    if (!((header.entry_valid >> index) & 1)) continue;
    const Entry entry = get_entry(bucket, route.family, index);
    const bool same_prefix = route.family == kFamilyV4 ? entry.prefix.v4() == route.prefix.v4()
                                                       : entry.prefix == route.prefix;
    if (entry.tenant == route.tenant && entry.length == route.length && same_prefix) {
      return static_cast<int>(index);
    }
  }
  return -1;
}

int free_entry(const Bucket& bucket, unsigned family) {
  const BucketHeader header = get_header(bucket);
  for (unsigned index = 0; index < entries_per_bucket(family); ++index) {
    if (!((header.entry_valid >> index) & 1)) return static_cast<int>(index);
  }
  return -1;
}

void place(Bucket& bucket, const Route& route, unsigned index) {
  Entry entry;
  entry.prefix = route.prefix;
  entry.length = static_cast<uint8_t>(route.length);
  entry.tenant = static_cast<uint8_t>(route.tenant);
  entry.nexthop = route.nexthop;
  set_entry(bucket, route.family, index, entry);
  BucketHeader header = get_header(bucket);
  header.entry_valid |= 1u << index;
  set_header(bucket, header);
}

bool same_route(const Route& a, const Route& b) {
  return a.tenant == b.tenant && a.family == b.family && a.length == b.length && a.prefix == b.prefix;
}

}  // namespace

AddStatus TableBuilder::add(const Route& input, int bank_select) {
  const unsigned bank = bank_of(input.tenant, bank_select);
  Route route = input;
  route.family &= 1;
  route.prefix = input.prefix.masked(input.length);
  route.nexthop &= 0xFFFFFF;

  const FamilyConfig& fc = config_.tenant.at(route.tenant).bank[bank].family[route.family];
  const int slot = fc.slot_of(route.length);
  const unsigned max_length = route.family == kFamilyV4 ? 32 : 128;
  if (slot < 0 || static_cast<unsigned>(slot) >= config_.p().banks || route.length > max_length) {
    return AddStatus::LengthInactive;
  }

  const uint64_t hash = lpm_hash(config_.matrix, route.prefix, route.length, route.family, fc.salt);
  const FilterProbe probe = filter_probe(hash, fc);
  const uint64_t primary = bucket_address(hash, fc);
  auto conflict = [&](uint64_t address) {
    auto it = bucket_family_.find(address);
    return it != bucket_family_.end() && it->second != route.family;
  };
  if (conflict(primary)) return AddStatus::FamilyConflict;

  // Replace the next hop of a present route
  const BucketHeader header = get_header(memory_.read(primary));
  std::vector<uint64_t> holders{primary};
  if (header.overflow_valid) holders.push_back(header.overflow_ptr << 6);
  for (uint64_t address : holders) {
    const int index = find_entry(memory_.read(address), route);
    if (index < 0) continue;
    Bucket& bucket = memory_.at(address);
    Entry entry = get_entry(bucket, route.family, static_cast<unsigned>(index));
    entry.nexthop = route.nexthop;
    set_entry(bucket, route.family, static_cast<unsigned>(index), entry);
    for (Route& known : routes_) {
      if (same_route(known, route)) known.nexthop = route.nexthop;
    }
    return AddStatus::Replaced;
  }

  // Primary bucket, then its overflow bucket
  AddStatus status = AddStatus::Added;
  const int index = free_entry(memory_.read(primary), route.family);
  if (index >= 0) {
    place(memory_.at(primary), route, static_cast<unsigned>(index));
    bucket_family_[primary] = route.family;
  } else if (header.overflow_valid) {
    const uint64_t overflow = header.overflow_ptr << 6;
    if (conflict(overflow)) return AddStatus::FamilyConflict;
    const int spare = free_entry(memory_.read(overflow), route.family);
    if (spare < 0) return AddStatus::NeedsSecondHop;
    place(memory_.at(overflow), route, static_cast<unsigned>(spare));
    bucket_family_[overflow] = route.family;
    status = AddStatus::AddedOverflow;
  } else {
    const std::optional<uint64_t> overflow = allocate_overflow(route.tenant);
    if (!overflow) return AddStatus::WindowFull;
    place(memory_.at(*overflow), route, 0);
    bucket_family_[*overflow] = route.family;
    link(primary, *overflow);
    ++overflow_count_;
    status = AddStatus::AddedOverflow;
  }

  count_bits(static_cast<unsigned>(slot), probe, +1);
  routes_.push_back(route);
  return status;
}

bool TableBuilder::remove(const Route& input, int bank_select) {
  const unsigned bank = bank_of(input.tenant, bank_select);
  Route route = input;
  route.family &= 1;
  route.prefix = input.prefix.masked(input.length);

  const FamilyConfig& fc = config_.tenant.at(route.tenant).bank[bank].family[route.family];
  const int slot = fc.slot_of(route.length);
  if (slot < 0) return false;
  const uint64_t hash = lpm_hash(config_.matrix, route.prefix, route.length, route.family, fc.salt);
  const uint64_t primary = bucket_address(hash, fc);

  BucketHeader header = get_header(memory_.read(primary));
  std::vector<uint64_t> holders{primary};
  if (header.overflow_valid) holders.push_back(header.overflow_ptr << 6);
  for (uint64_t address : holders) {
    const int index = find_entry(memory_.read(address), route);
    if (index < 0) continue;

    // Clear the valid bit, then mark the entry deleted
    Bucket& bucket = memory_.at(address);
    BucketHeader holder = get_header(bucket);
    holder.entry_valid = static_cast<uint8_t>(holder.entry_valid & ~(1u << index));
    set_header(bucket, holder);
    Entry entry = get_entry(bucket, route.family, static_cast<unsigned>(index));
    entry.length = kLenUnused;
    set_entry(bucket, route.family, static_cast<unsigned>(index), entry);

    // Unlink an overflow bucket left empty
    if (address != primary && holder.entry_valid == 0) {
      Bucket& first = memory_.at(primary);
      header = get_header(first);
      header.overflow_valid = false;
      set_header(first, header);
    }

    count_bits(static_cast<unsigned>(slot), filter_probe(hash, fc), -1);
    for (auto it = routes_.begin(); it != routes_.end(); ++it) {
      if (same_route(*it, route)) {
        routes_.erase(it);
        break;
      }
    }
    return true;
  }
  return false;
}

void TableBuilder::inject_false_positive(unsigned tenant, unsigned family, const Key& key,
                                         unsigned length, int bank) {
  const FamilyConfig& fc = config_.tenant.at(tenant).bank[bank_of(tenant, bank)].family[family & 1];
  const int slot = fc.slot_of(length);
  if (slot < 0 || static_cast<unsigned>(slot) >= config_.p().banks) return;
  const uint64_t hash = lpm_hash(config_.matrix, key, length, family & 1, fc.salt);
  count_bits(static_cast<unsigned>(slot), filter_probe(hash, fc), +1);
}

void TableBuilder::inject_all_false_positives(unsigned tenant, unsigned family, const Key& key,
                                              int bank) {
  const FamilyConfig& fc = config_.tenant.at(tenant).bank[bank_of(tenant, bank)].family[family & 1];
  for (unsigned slot = 0; slot < config_.p().banks; ++slot) {
    if (fc.lengths[slot] != kLenUnused) inject_false_positive(tenant, family, key, fc.lengths[slot], bank);
  }
}

void TableBuilder::link(uint64_t primary_address, uint64_t overflow_address) {
  Bucket& bucket = memory_.at(primary_address);
  BucketHeader header = get_header(bucket);
  header.overflow_valid = true;
  header.overflow_ptr = overflow_address >> 6;
  set_header(bucket, header);
}

std::optional<uint64_t> TableBuilder::allocate_overflow(unsigned tenant) {
  const TenantConfig& tc = config_.tenant.at(tenant);
  if (tc.window_log2 < 6 || tc.window_log2 > 40) return std::nullopt;
  const uint64_t window_end = tc.window_base + (uint64_t{1} << tc.window_log2);

  // Tables of every tenant, bank and family in use
  std::vector<std::pair<uint64_t, uint64_t>> tables;
  for (const TenantConfig& other : config_.tenant) {
    for (const BankConfig& bc : other.bank) {
      for (const FamilyConfig& fc : bc.family) {
        if (fc.valid_slots() == 0 || fc.table_log2 > 34) continue;
        tables.emplace_back(fc.table_base, fc.table_base + (uint64_t{64} << fc.table_log2));
      }
    }
  }

  auto cursor_it = overflow_cursor_.find(tenant);
  uint64_t cursor = cursor_it == overflow_cursor_.end() ? tc.window_base : cursor_it->second;
  while (cursor + kBucketBytes <= window_end) {
    bool moved = false;
    for (const auto& table : tables) {
      if (cursor >= table.first && cursor < table.second) {
        cursor = table.second;
        moved = true;
      }
    }
    if (moved) continue;
    if (memory_.contains(cursor)) {
      cursor += kBucketBytes;
      continue;
    }
    overflow_cursor_[tenant] = cursor + kBucketBytes;
    return cursor;
  }
  overflow_cursor_[tenant] = cursor;
  return std::nullopt;
}

// Trie

struct Trie::Node {
  std::unique_ptr<Node> child[2];
  bool has_route = false;
  uint32_t nexthop = 0;
};

Trie::Trie() : root_(new Node) {}
Trie::~Trie() = default;
Trie::Trie(Trie&&) noexcept = default;
Trie& Trie::operator=(Trie&&) noexcept = default;

void Trie::insert(const Key& prefix, unsigned length, uint32_t nexthop) {
  Node* node = root_.get();
  for (unsigned depth = 0; depth < length && depth < 128; ++depth) {
    std::unique_ptr<Node>& next = node->child[prefix.bit(127 - depth)];
    if (!next) next.reset(new Node);
    node = next.get();
  }
  if (!node->has_route) ++size_;
  node->has_route = true;
  node->nexthop = nexthop & 0xFFFFFF;
}

bool Trie::erase(const Key& prefix, unsigned length) {
  Node* node = root_.get();
  for (unsigned depth = 0; depth < length && node; ++depth) {
    node = node->child[prefix.bit(127 - depth)].get();
  }
  if (!node || !node->has_route) return false;
  node->has_route = false;
  --size_;
  return true;
}

std::optional<Match> Trie::lookup(const Key& key, unsigned family,
                                  const std::array<bool, 129>* allowed) const {
  const unsigned limit = family == kFamilyV4 ? 32 : 128;
  std::optional<Match> best;
  const Node* node = root_.get();
  for (unsigned depth = 0; node; ++depth) {
    if (node->has_route && (!allowed || (*allowed)[depth])) best = Match{depth, node->nexthop};
    if (depth == limit) break;
    node = node->child[key.bit(127 - depth)].get();
  }
  return best;
}

TrieSet::TrieSet(unsigned tenants) : tries_(tenants * 2) {}

void TrieSet::insert(const Route& route) {
  at(route.tenant, route.family & 1).insert(route.prefix.masked(route.length), route.length, route.nexthop);
}

bool TrieSet::erase(const Route& route) {
  return at(route.tenant, route.family & 1).erase(route.prefix.masked(route.length), route.length);
}

}  // namespace swl
