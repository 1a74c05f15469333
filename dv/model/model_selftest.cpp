// Self-test of the reference model
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "swl_model.h"

using namespace swl;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  if (condition) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
}

// Counts failures of a loop and reports it as one check
struct Group {
  std::string name;
  unsigned errors = 0;
  std::string first;

  explicit Group(std::string n) : name(std::move(n)) {}
  void fail(const std::string& detail) {
    if (errors++ == 0) first = detail;
  }
  ~Group() {
    check(errors == 0, name, errors ? std::to_string(errors) + " errors, first: " + first : "");
  }
};

// H3 written out bit by bit from the definition, sharing nothing with the model
uint64_t direct_hash(const Matrix& matrix, const Key& key, unsigned length, unsigned family,
                     uint64_t salt) {
  bool x[kMatrixRows] = {};
  x[0] = family & 1;
  for (unsigned i = 0; i < 8; ++i) x[1 + i] = (length >> i) & 1;
  for (unsigned i = 0; i < 128; ++i) {
    const bool kept = 127 - i < length;  // key bit i is among the length MSBs
    const bool bit = i < 64 ? (key.lo >> i) & 1 : (key.hi >> (i - 64)) & 1;
    x[9 + i] = kept && bit;
  }
  uint64_t hash = 0;
  for (unsigned i = 0; i < kMatrixRows; ++i) {
    if (x[i]) hash ^= matrix[i];
  }
  return hash ^ salt;
}

// Linear longest-prefix search over a route list
std::optional<Match> linear_lpm(const std::vector<Route>& routes, unsigned tenant, unsigned family,
                                const Key& key) {
  std::optional<Match> best;
  for (const Route& route : routes) {
    if (route.tenant != tenant || route.family != family) continue;
    if (key.masked(route.length) != route.prefix.masked(route.length)) continue;
    if (!best || route.length > best->length) best = Match{route.length, route.nexthop};
  }
  return best;
}

// One tenant, IPv4 lengths 32, 24, 16, 8, 0, IPv6 lengths 128, 64, 48
Config crafted_config(unsigned table_log2, unsigned budget) {
  Config config(Build::Large);
  config.matrix = random_matrix(7);
  config.enable = true;
  TenantConfig& tc = config.tenant[0];
  tc.enable = true;
  tc.window_base = uint64_t{1} << 32;
  tc.window_log2 = 32;
  for (BankConfig& bank : tc.bank) {
    bank.budget = budget;
    FamilyConfig& v4 = bank.family[kFamilyV4];
    FamilyConfig& v6 = bank.family[kFamilyV6];
    const uint8_t v4_lengths[] = {32, 24, 16, 8, 0};
    const uint8_t v6_lengths[] = {128, 64, 48};
    for (unsigned i = 0; i < 5; ++i) v4.lengths[i] = v4_lengths[i];
    for (unsigned i = 0; i < 3; ++i) v6.lengths[i] = v6_lengths[i];
    v4.region_base = 0;
    v4.region_log2 = 6;
    v6.region_base = 64;
    v6.region_log2 = 6;
    v4.table_base = tc.window_base;
    v4.table_log2 = table_log2;
    v6.table_base = tc.window_base + (uint64_t{64} << table_log2);
    v6.table_log2 = table_log2;
    v4.salt = 0x1234567890ABCDEFull;
    v6.salt = 0x0FEDCBA987654321ull;
    v4.default_valid = true;
    v4.default_nexthop = 0xD0D0D0;
  }
  tc.bank[1] = tc.bank[0];
  return config;
}

unsigned count_overflow(const Prediction& prediction) {
  unsigned count = 0;
  for (const BucketRead& read : prediction.reads) count += read.overflow;
  return count;
}

// Keys, hash and formats

void test_keys() {
  const Key key = Key::ipv6(0xFEDCBA9876543210ull, 0x0123456789ABCDEFull);
  check(key.masked(0) == Key{}, "mask /0");
  check(key.masked(128) == key, "mask /128");
  check(key.masked(64) == Key::ipv6(key.hi, 0), "mask /64");
  check(key.masked(1) == Key::ipv6(0x8000000000000000ull, 0), "mask /1");
  check(key.masked(65) == Key::ipv6(key.hi, 0), "mask /65");
  check(key.masked(72) == Key::ipv6(key.hi, 0x0100000000000000ull), "mask /72");
  check(Key::ipv4(0xC0A80101).masked(24) == Key::ipv4(0xC0A80100), "mask IPv4 /24");
  check(Key::ipv4(0xC0A80101).masked(32) == Key::ipv4(0xC0A80101), "mask IPv4 /32");
  check(key.bit(127) && key.bit(0) && !key.bit(64) && key.bit(68), "key bit order");
}

void test_hash() {
  std::mt19937_64 rng(11);
  {
    Group group("H3 against the bit-by-bit definition");
    for (unsigned n = 0; n < 20000; ++n) {
      const Matrix matrix = random_matrix(rng());
      const unsigned family = rng() % 2;
      const Key key = random_key(family, rng);
      const unsigned length = rng() % (family == kFamilyV4 ? 33 : 129);
      const uint64_t salt = rng();
      const uint64_t got = lpm_hash(matrix, key, length, family, salt);
      const uint64_t want = direct_hash(matrix, key, length, family, salt);
      if (got != want) group.fail("length " + std::to_string(length));
    }
  }

  // Single rows pick out the bit positions of the definition
  Matrix identity{};
  for (unsigned i = 0; i < kMatrixRows; ++i) identity[i] = uint64_t{1} << (i % 64);
  check(lpm_hash(identity, Key{}, 0, 1, 0) == 1, "x[0] is the family");
  check(lpm_hash(identity, Key{}, 0x80, 0, 0) == uint64_t{1} << 8, "x[8] is length bit 7");
  Matrix last{};
  last[136] = 0xABCD;
  check(lpm_hash(last, Key::ipv6(uint64_t{1} << 63, 0), 1, 0, 0) == 0xABCD, "x[136] is key bit 127");
  check(lpm_hash(last, Key::ipv6(uint64_t{1} << 63, 0), 0, 0, 0) == 0, "key bit 127 masked at /0");
  Matrix first_key{};
  first_key[9] = 0x55;
  check(lpm_hash(first_key, Key::ipv6(0, 1), 128, 1, 0) == 0x55, "x[9] is key bit 0");
  check(lpm_hash(first_key, Key::ipv6(0, 1), 127, 1, 0) == 0, "key bit 0 masked at /127");

  // Filter word, bit positions and bucket address
  Group group("filter probe and bucket address");
  for (unsigned n = 0; n < 5000; ++n) {
    const uint64_t hash = rng();
    FamilyConfig fc;
    fc.region_log2 = rng() % 13;
    fc.region_base = (rng() % 4096) & ~((1u << fc.region_log2) - 1);
    fc.table_log2 = rng() % 35;
    fc.table_base = (rng() & ((uint64_t{1} << 40) - 1)) & ~((uint64_t{64} << fc.table_log2) - 1);
    const FilterProbe probe = filter_probe(hash, fc);
    uint32_t word = fc.region_base;
    for (unsigned b = 0; b < fc.region_log2; ++b) word |= ((hash >> b) & 1) << b;
    uint64_t address = fc.table_base;
    for (unsigned b = 0; b < fc.table_log2; ++b) address |= ((hash >> (30 + b)) & 1) << (6 + b);
    const bool ok = probe.word == word && probe.bits[0] == ((hash >> 12) & 63) &&
                    probe.bits[1] == ((hash >> 18) & 63) && probe.bits[2] == ((hash >> 24) & 63) &&
                    bucket_address(hash, fc) == address;
    if (!ok) group.fail("hash " + std::to_string(hash));
  }
}

void test_formats() {
  // Bucket header and entries at their byte positions
  Bucket bucket{};
  set_header(bucket, {0x5, true, 0x3FFFFFFFFull});
  check(bucket[0] == 0xF5 && bucket[4] == 0x7F && bucket[5] == 0, "header bytes");
  const BucketHeader header = get_header(bucket);
  check(header.entry_valid == 5 && header.overflow_valid && header.overflow_ptr == 0x3FFFFFFFFull,
        "header round trip");

  Bucket v4{};
  set_entry(v4, kFamilyV4, 1, {Key::ipv4(0xC0A80100), 24, 9, 0x123456});
  check(v4[20] == 0x00 && v4[21] == 0x01 && v4[22] == 0xA8 && v4[23] == 0xC0, "IPv4 prefix bytes");
  check(v4[24] == 24 && v4[25] == 9 && v4[29] == 0x56 && v4[31] == 0x12, "IPv4 length, tenant, next hop");
  const Entry e4 = get_entry(v4, kFamilyV4, 1);
  check(e4.prefix == Key::ipv4(0xC0A80100) && e4.length == 24 && e4.tenant == 9 && e4.nexthop == 0x123456,
        "IPv4 entry round trip");

  Bucket v6{};
  set_entry(v6, kFamilyV6, 1, {Key::ipv6(0x2001'0DB8'0000'0000ull, 0x11), 128, 3, 0xABCDEF});
  check(v6[32] == 0x11 && v6[47] == 0x20 && v6[48] == 128 && v6[49] == 3, "IPv6 entry bytes");
  check(v6[53] == 0xEF && v6[55] == 0xAB && v6[56] == 0, "IPv6 next hop bytes");

  uint32_t words[16];
  bucket_beat_words(v6, 1, 2, words);
  check(words[0] == 0x11 && words[3] == 0x2001'0DB8u && words[7] == 0, "beat words of the second beat");

  // Result and request packing
  Result result;
  result.tag = 0xBEEF;
  result.tenant = 0xA;
  result.family = 1;
  result.status = Status::Default;
  result.length = 0x80;
  result.nexthop = 0xFFFFFF;
  const uint64_t word = result.pack();
  check(word == (0xBEEFull | (0xAull << 16) | (1ull << 20) | (1ull << 21) | (0x80ull << 23) |
                 (0xFFFFFFull << 31)),
        "result packing");
  check(Result::unpack(word) == result, "result round trip");
  LookupRequest request;
  request.key = Key::ipv4(0x0A000001);
  request.tag = 0x1234;
  request.tenant = 3;
  request.family = 1;
  uint32_t request_words[5];
  pack_request(request, request_words);
  check(request_words[3] == 0x0A000001 && request_words[4] == (0x1234u | (3u << 16) | (1u << 20)),
        "request packing");
}

// Trie against a linear search

void test_trie() {
  std::mt19937_64 rng(21);
  std::vector<Route> routes;
  TrieSet tries(2);
  for (unsigned n = 0; n < 3000; ++n) {
    Route route;
    route.tenant = rng() % 2;
    route.family = rng() % 2;
    route.length = rng() % (route.family == kFamilyV4 ? 33 : 129);
    // Short prefixes from a few roots so that they nest
    Key key = random_key(route.family, rng);
    key.hi = (key.hi & 0x0000FFFFFFFFFFFFull) | (static_cast<uint64_t>(rng() % 4) << 62);
    if (route.family == kFamilyV4) key = Key::ipv4(key.v4());
    route.prefix = key.masked(route.length);
    route.nexthop = rng() & 0xFFFFFF;
    bool duplicate = false;
    for (Route& known : routes) {
      if (known.tenant == route.tenant && known.family == route.family &&
          known.length == route.length && known.prefix == route.prefix) {
        known.nexthop = route.nexthop;
        duplicate = true;
      }
    }
    if (!duplicate) routes.push_back(route);
    tries.insert(route);
  }
  Group group("trie against a linear search");
  for (unsigned n = 0; n < 20000; ++n) {
    const Route& near = routes[rng() % routes.size()];
    const unsigned tenant = n % 4 ? near.tenant : rng() % 2;
    const unsigned f = near.family;
    const Key key = n % 2 ? random_key_under(near, rng) : random_key(f, rng);
    const std::optional<Match> want = linear_lpm(routes, tenant, f, key);
    const std::optional<Match> got = tries.at(tenant, f).lookup(key, f);
    const bool same = want.has_value() == got.has_value() &&
                      (!want || (want->length == got->length && want->nexthop == got->nexthop));
    if (!same) group.fail(to_string(key, f));
  }
}

void test_trie_lengths() {
  Trie trie;
  trie.insert(Key::ipv4(0x0A000000), 8, 1);
  trie.insert(Key::ipv4(0x0A010000), 16, 2);
  trie.insert(Key::ipv4(0x0A010100), 24, 3);
  std::array<bool, 129> allowed{};
  allowed[8] = allowed[16] = true;
  const std::optional<Match> all = trie.lookup(Key::ipv4(0x0A010101), kFamilyV4);
  const std::optional<Match> some = trie.lookup(Key::ipv4(0x0A010101), kFamilyV4, &allowed);
  check(all && all->length == 24 && all->nexthop == 3, "trie longest match");
  check(some && some->length == 16 && some->nexthop == 2, "trie restricted to allowed lengths");
  allowed.fill(false);
  check(!trie.lookup(Key::ipv4(0x0A010101), kFamilyV4, &allowed), "trie with no allowed length");
  check(trie.erase(Key::ipv4(0x0A010100), 24) && trie.size() == 2 &&
            trie.lookup(Key::ipv4(0x0A010101), kFamilyV4)->length == 16,
        "trie erase");
}

// Transaction model against the trie on random tables

void random_tables(Build build, uint64_t seed, unsigned routes_per_family, bool false_positives,
                   unsigned table_log2) {
  RandomConfigOptions options;
  options.v4_slots = 6 + seed % 10;
  options.v6_slots = 4 + seed % 12;
  options.table_log2 = table_log2;
  const Config config = random_config(build, seed, options);
  const BuildParams& p = config.p();
  std::mt19937_64 rng(seed * 7919 + 1);
  TableBuilder builder(config);
  TrieSet tries(p.tenants);
  unsigned rejected = 0;
  unsigned overflowed = 0;

  for (unsigned t = 0; t < p.tenants; ++t) {
    for (unsigned f = 0; f < 2; ++f) {
      for (unsigned n = 0; n < routes_per_family; ++n) {
        const Route route = random_route(config, t, f, rng);
        const AddStatus status = builder.add(route);
        if (status == AddStatus::Added || status == AddStatus::AddedOverflow ||
            status == AddStatus::Replaced) {
          tries.insert(route);
          overflowed += status == AddStatus::AddedOverflow;
        } else {
          ++rejected;
        }
      }
    }
  }

  const std::string name = std::string(build == Build::Small ? "small" : "large") + " seed " +
                           std::to_string(seed) + (false_positives ? " with false positives" : "");
  Group group("model against trie, " + name);
  uint64_t reads = 0;
  uint64_t lookups = 0;
  for (unsigned n = 0; n < 4000; ++n) {
    LookupRequest request;
    request.tenant = rng() % p.tenants;
    request.family = rng() % 2;
    request.tag = static_cast<uint16_t>(n);
    const std::vector<Route>& known = builder.routes();
    const Route& near = known[rng() % known.size()];
    if (n % 3 != 0) {
      request.tenant = near.tenant;
      request.family = near.family;
      request.key = random_key_under(near, rng);
    } else {
      request.key = random_key(request.family, rng);
    }
    if (false_positives && n % 2) {
      builder.inject_all_false_positives(request.tenant, request.family, request.key);
    }
    const Prediction prediction = predict(config, builder.filters(), builder.memory(), request);
    const std::string message =
        check_against_trie(config, tries, request, admission_of(config, request.tenant), prediction);
    if (!message.empty()) group.fail(message);
    if (prediction.result.status == Status::Error) group.fail("ERROR on a clean table");
    reads += prediction.reads.size();
    ++lookups;
  }

  // Every route found under its own prefix
  for (const Route& route : builder.routes()) {
    LookupRequest request;
    request.tenant = route.tenant;
    request.family = route.family;
    request.key = random_key_under(route, rng);
    const Prediction prediction = predict(config, builder.filters(), builder.memory(), request);
    if (prediction.result.status != Status::Hit || prediction.result.length < route.length) {
      group.fail("route not found: " + to_string(route.prefix, route.family) + "/" +
                 std::to_string(route.length));
    }
  }
  std::printf("  %s: %zu routes, %u in overflow, %u rejected, %.3f reads per lookup\n",
              name.c_str(), builder.routes().size(), overflowed, rejected,
              static_cast<double>(reads) / lookups);
}

void test_removal() {
  const Config config = random_config(Build::Small, 5, {});
  std::mt19937_64 rng(55);
  TableBuilder builder(config);
  TrieSet tries(config.p().tenants);
  std::vector<Route> added;
  for (unsigned n = 0; n < 400; ++n) {
    const Route route = random_route(config, rng() % 4, rng() % 2, rng);
    const AddStatus status = builder.add(route);
    if (status == AddStatus::Added || status == AddStatus::AddedOverflow) added.push_back(route);
    if (status == AddStatus::Added || status == AddStatus::AddedOverflow || status == AddStatus::Replaced) {
      tries.insert(route);
    }
  }
  for (size_t i = 0; i < added.size(); i += 2) {
    check(builder.remove(added[i]) && tries.erase(added[i]), "remove a present route");
  }
  Group group("model against trie after removals");
  for (size_t i = 0; i < added.size(); ++i) {
    LookupRequest request;
    request.tenant = added[i].tenant;
    request.family = added[i].family;
    request.key = random_key_under(added[i], rng);
    const Prediction prediction = predict(config, builder.filters(), builder.memory(), request);
    const std::string message =
        check_against_trie(config, tries, request, admission_of(config, request.tenant), prediction);
    if (!message.empty()) group.fail(message);
  }
}

// Read counts on crafted tables

void test_read_counts() {
  const Key key = Key::ipv4(0xC0A80101);
  LookupRequest request;
  request.key = key;
  request.tag = 7;

  {
    const Config config = crafted_config(10, 32);
    TableBuilder builder(config);
    const Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.reads.empty() && p.result.status == Status::Default && p.result.nexthop == 0xD0D0D0,
          "no candidate gives DEFAULT without reads");
  }

  // Every active length a false positive
  for (unsigned budget : {1u, 2u, 3u, 5u, 32u}) {
    const Config config = crafted_config(10, budget);
    TableBuilder builder(config);
    builder.inject_all_false_positives(0, kFamilyV4, key);
    const Prediction p = predict(config, builder.filters(), builder.memory(), request);
    const unsigned rounds = (5 + budget - 1) / budget;
    check(p.reads.size() == 5 && p.rounds == rounds && p.result.status == Status::Default,
          "five false positives, budget " + std::to_string(budget),
          std::to_string(p.reads.size()) + " reads, " + std::to_string(p.rounds) + " rounds");
    check(false_positive_reads(p) == 5, "every read of an all-false lookup is a false positive");
  }

  // Hit on the longest slot still makes every read of its round
  {
    const Config config = crafted_config(10, 32);
    TableBuilder builder(config);
    check(builder.add({0, kFamilyV4, key, 32, 0x000111}) == AddStatus::Added, "add /32");
    builder.inject_all_false_positives(0, kFamilyV4, key);
    const Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.reads.size() == 5 && p.result.status == Status::Hit && p.result.length == 32 &&
              p.result.nexthop == 0x111,
          "hit on slot 0 with four more candidates in its round");
  }

  // Hit in the second round ends the rounds there
  {
    const Config config = crafted_config(10, 2);
    TableBuilder builder(config);
    builder.add({0, kFamilyV4, key, 16, 0x000222});
    builder.inject_all_false_positives(0, kFamilyV4, key);
    const Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.reads.size() == 4 && p.rounds == 2 && p.result.length == 16, "hit in round two of budget 2",
          std::to_string(p.reads.size()) + " reads");
    check(false_positive_reads(p) == 3, "three missed candidates before and beside the hit",
          std::to_string(false_positive_reads(p)));
    check(p.reads[0].slot == 0 && p.reads[1].slot == 1 && p.reads[2].slot == 2 && p.reads[3].slot == 3 &&
              p.reads[2].round == 1,
          "reads in slot order by round");
  }

  // Overflow read for a non-matching primary with an in-window pointer
  {
    const Config config = crafted_config(10, 32);
    TableBuilder builder(config);
    builder.inject_false_positive(0, kFamilyV4, key, 24);
    const uint64_t primary = bucket_address(
        lpm_hash(config.matrix, key, 24, kFamilyV4, config.tenant[0].bank[0].family[0].salt),
        config.tenant[0].bank[0].family[0]);
    const uint64_t spare = config.tenant[0].window_base + (uint64_t{1} << 20);
    builder.link(primary, spare);
    builder.link(spare, spare + 64);  // never followed
    builder.inject_false_positive(0, kFamilyV4, key, 32);
    Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.reads.size() == 3 && count_overflow(p) == 1 && p.result.status == Status::Default,
          "one overflow read, no second hop", std::to_string(p.reads.size()) + " reads");
    check(p.reads.back().overflow && p.reads.back().address == spare && p.reads.back().slot == 1,
          "overflow read follows the round's primaries");
    check(false_positive_reads(p) == 3, "a missed candidate with its overflow read counts twice");

    // Pointer outside the window
    builder.link(primary, uint64_t{3} << 32);
    p = predict(config, builder.filters(), builder.memory(), request);
    check(p.reads.size() == 2 && count_overflow(p) == 0 && p.result.status == Status::Error &&
              p.err_causes == kErrOverflowWindow && p.decisive_err_causes == kErrOverflowWindow,
          "overflow pointer outside the window resolves as ERROR without a read");
    check(false_positive_reads(p) == 1, "an ERROR candidate is no false positive");
  }

  // Full primary: route in the overflow bucket, then a second hop is refused
  {
    const Config config = crafted_config(0, 32);
    TableBuilder builder(config);
    std::vector<AddStatus> statuses;
    for (unsigned n = 0; n < 9; ++n) {
      statuses.push_back(builder.add({0, kFamilyV4, Key::ipv4(0x0A000000 + (n << 8)), 24, n + 1}));
    }
    check(statuses[3] == AddStatus::Added && statuses[4] == AddStatus::AddedOverflow &&
              statuses[7] == AddStatus::AddedOverflow && statuses[8] == AddStatus::NeedsSecondHop,
          "primary fills, overflow fills, second hop refused");
    check(builder.overflow_buckets() == 1, "one overflow bucket allocated");
    const uint64_t overflow = get_header(builder.memory().read(config.tenant[0].window_base)).overflow_ptr << 6;
    const FamilyConfig& v4 = config.tenant[0].bank[0].family[0];
    const FamilyConfig& v6 = config.tenant[0].bank[0].family[1];
    check(overflow != v4.table_base && overflow != v6.table_base &&
              (overflow >> 32) == (config.tenant[0].window_base >> 32),
          "overflow bucket in the window, outside the tables");

    LookupRequest deep;
    deep.key = Key::ipv4(0x0A000601);
    const Prediction p = predict(config, builder.filters(), builder.memory(), deep);
    check(p.result.status == Status::Hit && p.result.nexthop == 7 && count_overflow(p) == 1,
          "hit in the overflow bucket");

    // Tenant isolation: the same prefix as another tenant never matches
    Config other = config;
    other.tenant[1] = other.tenant[0];
    other.tenant[1].window_base = config.tenant[0].window_base;
    LookupRequest foreign = deep;
    foreign.tenant = 1;
    const Prediction q = predict(other, builder.filters(), builder.memory(), foreign);
    check(q.result.status != Status::Hit, "no tenant matches another tenant's entry");
    check(tenant_of_address(config, overflow) == 0 && tenant_of_address(config, 0) == -1,
          "tenant of an address");
  }

  // Read errors
  {
    const Config config = crafted_config(10, 32);
    TableBuilder builder(config);
    builder.add({0, kFamilyV4, key, 24, 0x333});
    builder.inject_all_false_positives(0, kFamilyV4, key);
    const FamilyConfig& v4 = config.tenant[0].bank[0].family[0];
    const uint64_t at32 = bucket_address(lpm_hash(config.matrix, key, 32, 0, v4.salt), v4);
    const uint64_t at8 = bucket_address(lpm_hash(config.matrix, key, 8, 0, v4.salt), v4);

    builder.mark_error(at8);
    Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Hit && p.result.length == 24 && p.reads.size() == 5 &&
              p.err_causes == kErrReadResp && p.decisive_err_causes == 0,
          "error on a shorter candidate leaves the hit");

    builder.memory().clear_error(at8);
    builder.mark_error(at32);
    p = predict(config, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Error && p.decisive_err_causes == kErrReadResp,
          "error on a longer candidate gives ERROR");

    // An error on the second beat only counts in the small build
    builder.memory().clear_error(at32);
    builder.mark_error(at32, 0x2);
    p = predict(config, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Hit, "second-beat error ignored with one beat");
    Config small = config;
    small.build = Build::Small;
    small.tenant.resize(4);
    p = predict(small, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Error, "second-beat error in the small build");
  }

  // /0 route and the IPv6 extremes
  {
    const Config config = crafted_config(10, 32);
    TableBuilder builder(config);
    builder.add({0, kFamilyV4, Key{}, 0, 0x444});
    const Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Hit && p.result.length == 0 && p.result.nexthop == 0x444 &&
              p.reads.size() == 1,
          "/0 route gives HIT with length 0");

    LookupRequest v6;
    v6.family = kFamilyV6;
    v6.key = Key::ipv6(0x20010DB800000000ull, 0xFFFF);
    builder.add({0, kFamilyV6, v6.key, 128, 0x555});
    builder.add({0, kFamilyV6, v6.key, 48, 0x666});
    Prediction q = predict(config, builder.filters(), builder.memory(), v6);
    check(q.result.status == Status::Hit && q.result.length == 128 && q.result.nexthop == 0x555, "/128 hit");
    v6.key.lo = 0;
    q = predict(config, builder.filters(), builder.memory(), v6);
    check(q.result.status == Status::Hit && q.result.length == 48 && q.result.nexthop == 0x666,
          "/48 hit under a /128");
    check(builder.add({0, kFamilyV6, v6.key, 56, 1}) == AddStatus::LengthInactive, "inactive length refused");
  }

  // Disabled and out-of-range tenants
  {
    Config config = crafted_config(10, 32);
    TableBuilder builder(config);
    builder.inject_all_false_positives(0, kFamilyV4, key);
    config.tenant[0].enable = false;
    Prediction p = predict(config, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Error && p.reads.empty(), "disabled tenant gives ERROR without reads");
    config.tenant[0].enable = true;
    config.enable = false;
    p = predict(config, builder.filters(), builder.memory(), request);
    check(p.result.status == Status::Error && p.reads.empty(), "disabled engine gives ERROR without reads");

    const Config small = random_config(Build::Small, 3);
    LookupRequest bad = request;
    bad.tenant = 9;
    p = predict(small, builder.filters(), builder.memory(), bad);
    check(p.dropped && p.err_causes == kErrBadTenant, "tenant of T or above is dropped");
  }
}

// Configuration checks, programming sequence and PSLVERR rules

void test_registers() {
  for (Build build : {Build::Large, Build::Small}) {
    const std::string name = build == Build::Small ? " (small)" : " (large)";
    for (uint64_t seed = 1; seed <= 4; ++seed) {
      RandomConfigOptions options;
      options.v4_slots = 40;
      options.v6_slots = 40;
      const Config config = random_config(build, seed, options);
      Group group("program sequence" + name + " seed " + std::to_string(seed));
      for (unsigned t = 0; t < config.p().tenants; ++t) {
        for (unsigned b = 0; b < 2; ++b) {
          for (const std::string& failure : check_bank(config, t, b)) group.fail(failure);
        }
      }
      for (bool skip : {false, true}) {
        RegisterModel regs(build);
        for (const ApbWrite& write : program_writes(config, skip)) {
          if (regs.write(write.address, write.data).slverr) {
            group.fail("PSLVERR at " + std::to_string(write.address) + ": " + regs.last_error());
          }
        }
        for (uint32_t address = 0; address < 0x10000; address += 4) {
          uint32_t want = 0;
          if (!config_register(config, static_cast<uint16_t>(address), want)) continue;
          const ApbResponse got = regs.read(static_cast<uint16_t>(address));
          if (got.slverr || got.rdata != want) group.fail("read back at " + std::to_string(address));
        }
      }
    }
  }

  const Build build = Build::Large;
  const Config good = random_config(build, 9);
  auto programmed = [&]() {
    RegisterModel regs(build);
    for (const ApbWrite& write : program_writes(good)) regs.write(write.address, write.data);
    return regs;
  };

  // Access rules
  {
    RegisterModel regs = programmed();
    check(regs.read(reg::kId).rdata == (16u | (32u << 8) | (0x10u << 24)), "ID of the large build");
    check(RegisterModel(Build::Small).read(reg::kId).rdata == (4u | (16u << 8) | (1u << 16) | (0x10u << 24)),
          "ID of the small build");
    check(regs.read(reg::kStatus).rdata == 3, "STATUS idle and enabled");
    check(RegisterModel(build).read(reg::tenant(0, reg::kWeight)).rdata == 1, "WEIGHT resets to 1");
    check(RegisterModel(build).read(reg::kUpdateWeight).rdata == 1, "UPDATE_WEIGHT resets to 1");
    check(RegisterModel(build).read(reg::family(0, 0, 1, reg::kLengths + 28)).rdata == 0xFFFFFFFF,
          "length codes reset to 255");
    check(RegisterModel(build).read(reg::kCheckStatus).rdata == 0, "CHECK_STATUS resets to 0");
    ApbResponse r = regs.read(0x0028);
    check(r.slverr && r.rdata == 0, "unmapped read");
    check(regs.write(0x0024, 1).slverr, "unmapped write");
    check(!regs.write(reg::stat(0, reg::kStatClear), 1).slverr, "statistics clear");
    check(regs.write(reg::stat(0, reg::kStatLookups), 1).slverr &&
              regs.write(reg::stat(0, reg::kStatLookups + 4), 1).slverr,
          "statistics counters are read-only");
    check(regs.write(reg::stat(0, 0x2C), 1).slverr && regs.read(reg::stat(0, 0x3C)).slverr,
          "statistics gap unmapped");
    check(RegisterModel(Build::Small).read(reg::stat(4, reg::kStatLookups)).slverr,
          "statistics of tenant 4 of the small build");
    regs.status().statistics[3][static_cast<unsigned>(Stat::Reads)] = 0x123456789ABCull;
    check(regs.read(reg::stat(3, reg::kStatReads + 4)).rdata == 0, "HI word before any LO read");
    check(regs.read(reg::stat(3, reg::kStatReads)).rdata == 0x56789ABC, "statistics LO word");
    regs.status().statistics[3][static_cast<unsigned>(Stat::Reads)] = 0xFFFF00000000ull;
    check(regs.read(reg::stat(3, reg::kStatReads + 4)).rdata == 0x1234, "HI word captured by the LO read");
    check(regs.read(reg::stat(3, reg::kStatReads)).rdata == 0 &&
              regs.read(reg::stat(3, reg::kStatReads + 4)).rdata == 0xFFFF,
          "HI word of the next LO read");
    check(!regs.write(reg::stat(3, reg::kStatClear), 0).slverr &&
              regs.status().statistics[3][static_cast<unsigned>(Stat::Reads)] != 0,
          "clear written with 0 changes nothing");
    check(!regs.write(reg::stat(3, reg::kStatClear), 1).slverr &&
              regs.status().statistics[3][static_cast<unsigned>(Stat::Reads)] == 0,
          "clear written with 1");
    check(regs.write(reg::tenant(0, 0x24), 1).slverr, "tenant gap unmapped");
    check(regs.write(reg::kMatrixBase + 8 * 137, 0).slverr, "past the matrix unmapped");
    check(RegisterModel(Build::Small).write(reg::tenant(4, reg::kWeight), 1).slverr, "tenant 4 of the small build");
    check(RegisterModel(Build::Small).write(reg::family(0, 1, 0, reg::kLengths + 16), 0).slverr,
          "LENGTHS[4] of the small build");
    check(!RegisterModel(Build::Small).write(reg::family(0, 1, 0, reg::kLengths + 12), 0).slverr,
          "LENGTHS[3] of the small build");
    check(regs.write(reg::kId, 0).slverr && regs.write(reg::kStatus, 0).slverr &&
              regs.write(reg::tenant(2, reg::kCharged), 0).slverr &&
              regs.write(reg::tenant(2, reg::kTenantStatus), 0).slverr,
          "read-only registers");
    check(regs.write(reg::kIrqMask, 0x3F, 0x7).slverr && regs.read(reg::kIrqMask).rdata == 0,
          "PSTRB other than 1111 changes nothing");
    regs.status().err_status = 0x26;
    check(!regs.write(reg::kErrStatus, 0x24).slverr && regs.read(reg::kErrStatus).rdata == 0x02,
          "ERR_STATUS clears on write one");
  }

  // Matrix
  {
    RegisterModel regs = programmed();
    check(regs.write(reg::matrix_lo(3), 1).slverr, "matrix while enabled");
    check(!regs.write(reg::kCtrl, 0).slverr, "engine disable");
    check(!regs.write(reg::matrix_hi(3), 1).slverr, "matrix while disabled and idle");
    regs.status().idle = false;
    check(regs.write(reg::matrix_lo(3), 1).slverr, "matrix while not idle");
  }

  // Tenant control and windows
  {
    RegisterModel regs = programmed();
    const uint16_t ctrl = reg::tenant(1, reg::kTenantCtrl);
    check(regs.write(ctrl, 3).slverr, "ACTIVE_BANK change while enabled");
    check(regs.write(reg::tenant(1, reg::kWindowLog2), 30).slverr, "WINDOW_LOG2 while enabled");
    check(regs.write(reg::tenant(1, reg::kWindowLo), 0).slverr, "WINDOW_LO while enabled");
    check(regs.write(reg::tenant(1, reg::kWindowHi), 0).slverr, "WINDOW_HI while enabled");
    check(!regs.write(ctrl, 1).slverr, "rewrite of the same ENABLE and bank");
    check(!regs.write(ctrl, 0).slverr, "disable");
    check(regs.write(ctrl, 3).slverr, "ACTIVE_BANK change in the enabling write");
    check(!regs.write(ctrl, 2).slverr && !regs.write(ctrl, 3).slverr, "bank change then enable");
    check(!regs.write(ctrl, 2).slverr, "disable keeping the bank");
    check(!regs.write(reg::tenant(1, reg::kWindowLog2), 5).slverr, "window write while disabled");
    check(regs.write(ctrl, 3).slverr && regs.config().tenant[1].enable == false,
          "ENABLE with a failing window");
    regs.write(reg::tenant(1, reg::kWindowLog2), 32);
    regs.write(reg::budget(1, 1), 0);
    check(regs.write(ctrl, 3).slverr, "ENABLE with a failing budget");
    regs.write(reg::budget(1, 1), 33);
    check(regs.write(ctrl, 3).slverr, "ENABLE with budget above B_MAX");
    regs.write(reg::budget(1, 1), 32);
    check(!regs.write(ctrl, 3).slverr, "ENABLE once the bank passes");
  }

  // Bank writes
  {
    RegisterModel regs = programmed();
    const uint16_t active = reg::family(2, 0, 0, reg::kSaltLo);
    const uint16_t shadow = reg::family(2, 1, 0, reg::kSaltLo);
    check(regs.write(active, 1).slverr, "active bank of an enabled tenant");
    check(!regs.write(shadow, 1).slverr, "shadow bank");
    regs.status().bank_in_use[2][1] = true;
    check(regs.write(shadow, 1).slverr, "bank in use");
    regs.status().bank_in_use[2][1] = false;
    regs.status().drain_busy[2] = true;
    check(regs.write(shadow, 1).slverr, "drain busy");
    check(regs.read(reg::kDrainBusy).rdata == 4 && regs.read(reg::tenant(2, reg::kTenantStatus)).rdata == 4,
          "drain busy read back");
  }

  // Guarantee raise against C
  {
    RegisterModel regs = programmed();
    const uint32_t each = good.tenant[0].guarantee;
    const uint32_t spare = 512 - 16 * each;
    check(!regs.write(reg::tenant(0, reg::kGuarantee), each + spare).slverr, "raise to exactly C");
    check(regs.write(reg::tenant(1, reg::kGuarantee), each + 1).slverr, "raise above C");
    check(!regs.write(reg::tenant(0, reg::kGuarantee), each).slverr, "lowering always passes");
    regs.status().shared_in_use = spare;
    check(regs.write(reg::tenant(0, reg::kGuarantee), each + 1).slverr, "raise against shared contexts in use");
    regs.status().shared_in_use = 0;
    regs.status().charged[5] = each + spare;
    check(regs.write(reg::tenant(0, reg::kGuarantee), each + 1).slverr, "raise against CHARGED above GUARANTEE");
  }

  // Configuration checks
  {
    auto fails = [&](const std::string& name, void (*edit)(Config&)) {
      Config config = random_config(build, 9);
      edit(config);
      check(!bank_passes(config, 0, 0), "check refuses " + name);
    };
    fails("unaligned window", [](Config& c) { c.tenant[0].window_base += 64; });
    fails("window log2 of 41", [](Config& c) { c.tenant[0].window_log2 = 41; });
    fails("increasing lengths", [](Config& c) { std::swap(c.tenant[0].bank[0].family[0].lengths[0], c.tenant[0].bank[0].family[0].lengths[1]); });
    fails("valid slot after an unused one", [](Config& c) { c.tenant[0].bank[0].family[1].lengths[31] = 1; });
    fails("IPv4 length 33", [](Config& c) { c.tenant[0].bank[0].family[0].lengths[0] = 33; });
    fails("IPv6 length 129", [](Config& c) { c.tenant[0].bank[0].family[1].lengths[0] = 129; });
    fails("region past the bank", [](Config& c) { c.tenant[0].bank[0].family[0].region_log2 = 13; });
    fails("unaligned region", [](Config& c) { c.tenant[0].bank[0].family[0].region_base += 1; });
    fails("overlapping regions", [](Config& c) { c.tenant[0].bank[0].family[1].region_base = c.tenant[0].bank[0].family[0].region_base; });
    fails("unaligned table", [](Config& c) { c.tenant[0].bank[0].family[1].table_base += 64; });
    fails("table outside the window", [](Config& c) { c.tenant[0].bank[0].family[0].table_log2 = 27; });
    fails("table log2 of 35", [](Config& c) { c.tenant[0].bank[0].family[0].table_log2 = 35; });
    fails("budget 0", [](Config& c) { c.tenant[0].bank[0].budget = 0; });

    Config config = random_config(build, 9);
    config.tenant[0].bank[0].family[1].lengths.fill(kLenUnused);
    config.tenant[0].bank[0].family[1].region_base = config.tenant[0].bank[0].family[0].region_base;
    config.tenant[0].bank[0].family[1].table_log2 = 40;
    check(bank_passes(config, 0, 0), "family without slots is not checked");

    // A misaligned window base fails the window rule alone while the tables
    // lie in the window with the base's low bits cleared
    Config shifted = random_config(build, 9);
    shifted.tenant[0].window_base += 64;
    CheckOutcome outcome = enable_checks(shifted, 0, 0);
    check(outcome.status == (kCheckWindow | kCheckTenantWindow | (1u << 24)),
          "misaligned window base sets WINDOW alone of the configuration bits");
    shifted.tenant[0].window_log2 = 12;
    shifted.tenant[0].bank[0].family[0].table_base = shifted.tenant[0].window_base - 64 + 4096;
    shifted.tenant[0].bank[0].family[0].table_log2 = 0;
    outcome = enable_checks(shifted, 0, 0);
    check((outcome.status & 0x3FF) == (kCheckWindow | kCheckTable),
          "table past the aligned window, inside the misaligned one");
    Config small = random_config(Build::Small, 9);
    small.tenant[0].bank[0].family[0].lengths[20] = 3;
    check(bank_passes(small, 0, 0), "slots past NB do not exist in the small build");
  }
}

void test_scoreboard() {
  Scoreboard board(4);
  auto make = [](unsigned tenant, uint16_t tag, Status status) {
    Prediction p;
    p.result.tenant = tenant;
    p.result.tag = tag;
    p.result.status = status;
    p.reads.resize(tag % 3);
    return p;
  };
  board.expect(make(0, 1, Status::Hit));
  board.expect(make(1, 2, Status::Miss));
  board.expect(make(0, 3, Status::Default));
  Prediction dropped = make(2, 9, Status::Miss);
  dropped.dropped = true;
  board.expect(dropped);
  check(board.pending() == 3 && board.expected_reads(0) == 1 && board.expected_reads() == 3,
        "scoreboard queues and read totals");
  check(board.statistics(0).lookups == 2 && board.statistics(0).reads == 1 &&
            board.statistics(2).lookups == 0,
        "statistics of admitted lookups");
  board.clear_statistics(0);
  check(board.statistics(0).lookups == 0 && board.expected_reads(0) == 1, "statistics clear");
  check(board.check(make(1, 2, Status::Miss).result.pack()).empty(), "tenants in any order");
  check(!board.check(make(0, 3, Status::Default).result.pack()).empty(), "order within a tenant");
  check(board.check(make(0, 3, Status::Default).result.pack()).empty(), "queue moves on after a mismatch");
  check(!board.check(make(3, 1, Status::Hit).result.pack()).empty(), "result of no lookup");
  check(!board.check(make(0, 3, Status::Default).result.pack() | (1ull << 60)).empty(), "reserved bits");
  check(board.pending() == 0 && board.errors() == 3, "scoreboard error count");
}


// Update commands: field positions, command effects against the trie, and
// the checker of results beside updates
void test_updates() {
  UpdateCommand command;
  command.op = 2;
  command.tag = 0xBEEF;
  command.tenant = 5;
  command.family = 1;
  command.prefix = Key::ipv6(uint64_t{1} << 63, 1);
  command.length = 0x81;
  command.nexthop = 0xABCDEF;
  command.bucket = 0x3FFFFFFFFull;
  command.spare_valid = true;
  command.filter_data = uint64_t{1} << 63;
  command.filter_word = 0xFFF;
  command.filter_bank = 0x1F;
  command.filter_valid = true;
  uint32_t words[12];
  pack_update(command, words);
  auto bit = [&words](unsigned index) { return (words[index / 32] >> (index % 32)) & 1; };
  check(words[0] == (2u | (0xBEEFu << 4) | (5u << 20) | (1u << 24) | (1u << 25)), "command bits 31:0");
  check(bit(152) && !bit(151) && bit(153) && bit(160) && !bit(159), "command prefix and length");
  check(bit(161) && bit(184) && bit(185) && bit(218) && !bit(219) && bit(253), "command next hop, bucket, spare");
  check(bit(317) && !bit(316) && bit(318) && bit(329) && bit(330) && bit(334) && bit(335) && !bit(336),
        "command filter fields");
  const UpdateResponse response = UpdateResponse::unpack(0x1151BEEFu);
  check(response.tag == 0xBEEF && response.tenant == 1 && response.status == UpdateStatus::NotFound &&
            response.step == UpdateStep::Check && response.reserved == 1,
        "response fields");

  // Random streams: every lookup agrees with the trie after every command
  for (unsigned b = 0; b < 2; ++b) {
    const Build build = b ? Build::Small : Build::Large;
    std::mt19937_64 rng(40 + b);
    RandomConfigOptions options;
    options.table_log2 = 3;
    options.budget = params(build).budget_max;
    Config config = random_config(build, 41 + b, options);
    TableBuilder tables(config);
    for (unsigned t = 0; t < config.p().tenants; ++t) {
      for (unsigned f = 0; f < 2; ++f) {
        for (unsigned i = 0; i < 8; ++i) tables.add(random_route(config, t, f, rng));
      }
    }
    UpdateModel model(config);
    model.load(tables);
    UpdateSoftware software(model);
    software.count_existing(tables.routes(), 0);
    std::vector<Route> live = tables.routes();
    unsigned statuses[16] = {};
    Group group(std::string(b ? "small" : "large") + " update stream against the trie");
    for (unsigned i = 0; i < 6000; ++i) {
      const unsigned tenant = rng() % config.p().tenants;
      const unsigned family = rng() % 2;
      UpdateCommand next;
      if (rng() % 2 || live.empty()) {
        const Route route = random_route(config, tenant, family, rng);
        live.push_back(route);
        next = software.add(route);
      } else {
        const size_t index = rng() % live.size();
        next = software.remove(live[index]);
        live.erase(live.begin() + static_cast<long>(index));
      }
      const UpdatePlan plan = model.execute(next);
      statuses[static_cast<unsigned>(plan.status) & 15]++;
      if (plan.status != UpdateStatus::Ok) software.undo(next);
      for (unsigned j = 0; j < 4; ++j) {
        LookupRequest request;
        request.tenant = rng() % config.p().tenants;
        request.family = rng() % 2;
        request.key = random_key(request.family, rng);
        if (!live.empty() && rng() % 2) {
          const Route& route = live[rng() % live.size()];
          request.tenant = route.tenant;
          request.family = route.family;
          request.key = random_key_under(route, rng);
        }
        const Prediction prediction = predict(config, model.filters(), model.memory(), request);
        const std::string message =
            check_against_trie(config, model.tries(), request, admission_of(config, request.tenant), prediction);
        if (!message.empty()) group.fail(message);
      }
    }
    check(statuses[0] > 0 && statuses[static_cast<unsigned>(UpdateStatus::Full)] > 0 &&
              statuses[static_cast<unsigned>(UpdateStatus::NotFound)] > 0,
          "update stream reaches OK, full and not found");
  }

  // Results beside a longer ADD and a DELETE of the shorter route
  Config config = random_config(Build::Large, 50, RandomConfigOptions{});
  FamilyConfig& fc = config.tenant[0].bank[0].family[0];
  fc.lengths.fill(kLenUnused);
  fc.lengths[0] = 24;
  fc.lengths[1] = 16;
  fc.default_valid = true;
  fc.default_nexthop = 7;
  config.tenant[0].bank[0].budget = 2;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  TableBuilder tables(config);
  const Route shorter{0, 0, Key::ipv4(0x0A010000), 16, 1};
  const Route longer{0, 0, Key::ipv4(0x0A010000), 24, 2};
  tables.add(shorter);
  UpdateModel model(config);
  model.load(tables);
  UpdateSoftware software(model);
  software.count_existing(tables.routes(), 0);
  UpdateScoreboard board(model);
  LookupRequest request;
  request.key = Key::ipv4(0x0A010003);
  auto result_word = [](Status status, unsigned length, uint32_t nexthop) {
    Result result;
    result.status = status;
    result.length = length;
    result.nexthop = nexthop;
    return result.pack();
  };
  const UpdateCommand add = software.add(longer);
  const UpdateCommand remove = software.remove(shorter);
  for (unsigned i = 0; i < 4; ++i) board.lookup_accepted(request);
  board.update_accepted(add);
  board.update_accepted(remove);
  const std::string first = board.result(result_word(Status::Hit, 16, 1));
  check(first.empty(), "beside updates: the route before both", first);
  check(board.result(result_word(Status::Hit, 24, 2)).empty(), "beside updates: the route after the ADD");
  // The ADD may still fail, so a DELETE seen without it waits for the ADD's
  // response, which fails it once the ADD succeeded
  check(board.result(result_word(Status::Default, 0, 7)).empty(),
        "beside updates: a DELETE seen without an ADD in flight waits for the ADD");
  check(!board.result(result_word(Status::Hit, 24, 3)).empty(), "beside updates: a next hop never written");
  const uint32_t ok = add.tag | (static_cast<uint32_t>(UpdateStatus::Ok) << 20);
  check(board.update_response(ok).size() == 1, "beside updates: a DELETE seen without the ADD that succeeded");
  check(!board.update_response(remove.tag | (static_cast<uint32_t>(UpdateStatus::NotFound) << 20)).empty(),
        "DELETE response with a wrong status");
  board.lookup_accepted(request);
  check(!board.result(result_word(Status::Hit, 16, 1)).empty(), "no overlap: only the tables as they are");

  // The same pair with an ADD that fails: a failed command changes nothing,
  // so the DELETE alone is the table after both
  {
    UpdateModel failing_model(config);
    failing_model.load(tables);
    UpdateScoreboard failing(failing_model);
    failing.contexts.resize(2);
    failing.contexts[0].failing_write = 0;
    for (unsigned i = 0; i < 3; ++i) failing.lookup_accepted(request);
    failing.update_accepted(add);
    failing.update_accepted(remove);
    check(failing.result(result_word(Status::Default, 0, 7)).empty(),
          "failed ADD: a DELETE seen without the ADD waits for the ADD");
    const uint32_t write_error = add.tag | (static_cast<uint32_t>(UpdateStatus::WriteResp) << 20) |
                                 (static_cast<uint32_t>(UpdateStep::EntryWrite) << 24);
    check(failing.update_response(write_error).empty(), "failed ADD: the DELETE seen alone is allowed");
    const uint32_t removed = remove.tag | (static_cast<uint32_t>(UpdateStatus::Ok) << 20);
    check(failing.update_response(removed).empty(), "failed ADD: DELETE response");
    check(failing.result(result_word(Status::Default, 0, 7)).empty(),
          "failed ADD: after both responses, the DELETE alone");
    check(!failing.result(result_word(Status::Hit, 24, 2)).empty(), "failed ADD: its route never in the table");
  }
}

// Isolation checks between tenants and CHECK_STATUS

void test_isolation() {
  const Build build = Build::Large;
  const Config good = random_config(build, 9);
  auto programmed = [&]() {
    RegisterModel regs(build);
    for (const ApbWrite& write : program_writes(good)) regs.write(write.address, write.data);
    return regs;
  };
  auto region = [](uint32_t base, uint32_t log2) { return base | (log2 << 16); };
  auto expect_status = [](uint32_t got, uint32_t want, const std::string& name) {
    check(got == want, name, "CHECK_STATUS " + check_status_string(got) + ", expected " + check_status_string(want));
  };
  const FamilyConfig& v4 = good.tenant[0].bank[0].family[0];
  const uint32_t log2 = v4.region_log2;
  const uint32_t size = 1u << log2;

  // Generated configurations keep tenants and families apart
  {
    Group group("random configurations pass the isolation checks");
    for (Build each : {Build::Large, Build::Small}) {
      for (uint64_t seed = 1; seed <= 4; ++seed) {
        Config config = random_config(each, seed);
        for (unsigned t = 0; t < config.p().tenants; ++t) {
          config.tenant[t].enable = false;
          const CheckOutcome enable = enable_checks(config, t, 0);
          if (!enable.passed()) group.fail("enable: " + check_status_string(enable.status));
          config.tenant[t].enable = true;
          const CheckOutcome flip = switch_checks(config, t);
          if (!flip.passed()) group.fail("switch: " + check_status_string(flip.status));
        }
      }
    }
  }

  // Region examples of the overlap definition
  {
    Config config = good;
    for (TenantConfig& tc : config.tenant) tc.enable = false;
    config.tenant[0].enable = true;
    config.tenant[0].bank[0].family[0].region_base = 0x100;
    config.tenant[0].bank[0].family[0].region_log2 = 8;
    config.tenant[0].bank[0].family[1].region_base = 0x300;
    config.tenant[1].bank[0].family[0].region_base = 0x400;
    config.tenant[1].bank[0].family[0].region_log2 = 4;
    config.tenant[1].bank[0].family[1].region_base = 0x1FF;
    config.tenant[1].bank[0].family[1].region_log2 = 0;
    check(!enable_checks(config, 1, 0).passed(), "regions (0x100, 8) and (0x1FF, 0) overlap");
    config.tenant[1].bank[0].family[1].region_base = 0x200;
    config.tenant[1].bank[0].family[1].region_log2 = 4;
    check(enable_checks(config, 1, 0).passed(), "regions (0x100, 8) and (0x200, 4) are apart");
  }

  // Tables of the two families of one bank
  {
    Config config = good;
    FamilyConfig& v6 = config.tenant[0].bank[0].family[1];
    v6.table_base = v4.table_base + (uint64_t{64} << v4.table_log2) - 64;
    v6.table_log2 = 0;
    const CheckOutcome last = enable_checks(config, 0, 0);
    check(!bank_passes(config, 0, 0) && last.status == (kCheckFamilyOverlap), "tables meet in the last bucket",
          check_status_string(last.status));
    v6.table_base += 64;
    check(bank_passes(config, 0, 0), "tables apart by one bucket");
    config.tenant[0].bank[0].family[1].lengths.fill(kLenUnused);
    v6.table_base = v4.table_base;
    check(bank_passes(config, 0, 0), "a table of a family without slots does not count");
  }

  // Enabling writes against other tenants
  {
    RegisterModel regs = programmed();
    const uint16_t ctrl = reg::tenant(1, reg::kTenantCtrl);
    const uint16_t v4_region = reg::family(1, 0, 0, reg::kRegion);
    check(regs.check_status() == 0, "CHECK_STATUS zero after programming");
    check(!regs.write(ctrl, 0).slverr, "disable tenant 1");
    const uint32_t own = region(good.tenant[1].bank[0].family[0].region_base, log2);

    regs.write(v4_region, region(good.tenant[0].bank[0].family[1].region_base + size - 1, 0));
    check(regs.write(ctrl, 1).slverr, "region on the last word of tenant 0's IPv6 region");
    expect_status(regs.read(reg::kCheckStatus).rdata, kCheckTenantRegion | (1u << 16), "tenant 0 named as zero");
    regs.write(v4_region, region(good.tenant[2].bank[0].family[0].region_base, 0));
    check(regs.write(ctrl, 1).slverr, "region on the first word of tenant 2's region");
    expect_status(regs.check_status(), kCheckTenantRegion | (1u << 16) | (2u << 24), "tenant 2 named");
    regs.write(v4_region, region(0, 11));
    check(regs.write(ctrl, 1).slverr, "region over tenants 0 to 3");
    expect_status(regs.check_status(), kCheckFamilyOverlap | kCheckTenantRegion | (1u << 16),
                  "lowest tenant named, own IPv6 region covered too");
    check(!regs.write(reg::tenant(2, reg::kTenantCtrl), 0).slverr, "disable tenant 2");
    regs.write(v4_region, region(good.tenant[2].bank[0].family[0].region_base, 0));
    check(!regs.write(ctrl, 1).slverr, "region of a disabled tenant is not claimed");
    check(!regs.write(ctrl, 0).slverr, "disable tenant 1 again");
    regs.status().drain_busy[2] = true;
    check(regs.write(ctrl, 1).slverr, "a draining tenant claims its old bank");
    regs.status().drain_busy[2] = false;
    regs.write(v4_region, own);

    // Windows
    const uint16_t window_lo = reg::tenant(1, reg::kWindowLo);
    const uint16_t window_hi = reg::tenant(1, reg::kWindowHi);
    const uint16_t window_log2 = reg::tenant(1, reg::kWindowLog2);
    regs.write(window_log2, 34);
    check(regs.write(ctrl, 1).slverr, "window over tenants 1 to 4, tenant 2 disabled");
    expect_status(regs.check_status(), kCheckWindow | kCheckTenantWindow | (1u << 16) | (3u << 24),
                  "unaligned window meets tenant 3");
    regs.write(window_log2, 32);
    regs.write(window_hi, 3);
    check(regs.write(ctrl, 1).slverr, "window equal to tenant 3's");
    const uint32_t tables_outside = kCheckTable | kCheckTenantWindow | (1u << 16) | (3u << 24);
    expect_status(regs.check_status(), tables_outside, "tenant 3's window named");
    check(!regs.write(reg::tenant(3, reg::kTenantCtrl), 0).slverr, "disable tenant 3");
    check(regs.write(ctrl, 1).slverr && regs.check_status() == (kCheckTable | (1u << 16)),
          "window of a disabled tenant is not held");
    regs.status().commanding[3] = true;
    check(regs.write(ctrl, 1).slverr && regs.check_status() == tables_outside,
          "a tenant with a command in flight holds its window");
    regs.status().commanding[1] = true;
    check(regs.write(window_hi, 1).slverr && regs.write(window_lo, 0).slverr && regs.write(window_log2, 32).slverr,
          "window writes while a command of the tenant is in flight");
    regs.status().commanding[1] = false;
    regs.status().commanding[3] = false;
    check(!regs.write(window_hi, 1).slverr && !regs.write(ctrl, 1).slverr, "tenant 1 enabled again");
    const uint32_t kept = regs.check_status();
    check(!regs.write(ctrl, 0).slverr && regs.check_status() == kept, "an accepted write keeps CHECK_STATUS");
    check(regs.write(reg::kCheckStatus, 0).slverr, "CHECK_STATUS is read-only");
  }

  // Epoch switches
  {
    RegisterModel regs = programmed();
    const FamilyConfig& active_v6 = good.tenant[1].bank[0].family[1];
    regs.write(reg::family(1, 1, 0, reg::kRegion), region(active_v6.region_base + size - 1, 0));
    check(!regs.epoch_switch(1), "shadow IPv4 region on the active IPv6 region");
    const uint32_t cross = kCheckFamilyOverlap | kCheckCrossFamily | kCheckSwitch | (1u << 16);
    expect_status(regs.check_status(), cross, "cross-family switch, the shadow IPv6 region covered too");
    regs.status().drain_busy[1] = true;
    regs.write(reg::family(1, 1, 0, reg::kRegion), region(0, 0));
    check(!regs.epoch_switch(1), "switch while the drain is busy");
    expect_status(regs.check_status(), cross, "drain busy keeps CHECK_STATUS");
    regs.status().drain_busy[1] = false;
    check(!regs.write(reg::family(1, 1, 0, reg::kRegion), region(0, 0)).slverr, "shadow region on tenant 0's");
    check(!regs.epoch_switch(1), "shadow region claimed by tenant 0");
    expect_status(regs.check_status(), kCheckTenantRegion | kCheckSwitch | (1u << 16), "tenant 0 claims it");
    check(!regs.write(reg::tenant(0, reg::kTenantCtrl), 0).slverr, "disable tenant 0");
    check(regs.epoch_switch(1), "switch once tenant 0 claims nothing");
    check(regs.write(reg::tenant(0, reg::kTenantCtrl), 1).slverr, "tenant 0 refused against the new active bank");
    expect_status(regs.check_status(), kCheckTenantRegion | (1u << 24), "tenant 1 named");
  }

  // Update commands
  {
    Config config = good;
    UpdateModel model(config);
    UpdateSoftware software(model);
    std::mt19937_64 rng(3);
    const Route route = random_route(config, 2, 0, rng);
    UpdateCommand add = software.add(route);
    add.length = 200;
    config.tenant[2].enable = false;
    UpdatePlan plan = model.plan(add);
    check(plan.status == UpdateStatus::Window && plan.step == UpdateStep::Check,
          "ADD of a disabled tenant, ahead of its length");
    UpdateCommand remove = software.remove(route);
    check(model.plan(remove).status == UpdateStatus::Window, "DELETE of a disabled tenant");
    check(model.plan(software.filter_write(2, 0, 0, config.tenant[2].bank[0].family[0].region_base, 1)).status ==
              UpdateStatus::Ok,
          "FILTER_WRITE of a disabled tenant");
    config.tenant[2].enable = true;
    check(model.plan(add).status == UpdateStatus::Config, "ADD of an enabled tenant reaches the length check");

    config.tenant[3].enable = false;
    config.tenant[3].bank[1].family[1].region_base = config.tenant[2].bank[0].family[0].region_base + size - 1;
    config.tenant[3].bank[1].family[1].region_log2 = 0;
    const uint32_t shared = config.tenant[2].bank[0].family[0].region_base + size - 1;
    check(model.plan(software.filter_write(2, 0, 4, shared, 1)).status == UpdateStatus::FilterRegion,
          "word in a region of a disabled tenant's shadow bank");
    check(model.plan(software.filter_write(2, 0, 4, shared - 1, 1)).status == UpdateStatus::Ok,
          "word next to it");
    config.tenant[3].bank[1].family[1].lengths.fill(kLenUnused);
    check(model.plan(software.filter_write(2, 0, 4, shared, 1)).status == UpdateStatus::Ok,
          "region of a family without slots does not count");

    config.tenant[1].bank[1].family[0].region_base = config.tenant[0].bank[0].family[0].region_base;
    UpdateContext context;
    plan = model.plan(software.epoch_switch(1), context);
    check(plan.status == UpdateStatus::Config && plan.step == UpdateStep::Switch &&
              plan.check_status == (kCheckTenantRegion | kCheckSwitch | (1u << 16)),
          "switch onto tenant 0's region", check_status_string(plan.check_status));
    model.apply(software.epoch_switch(1), plan);
    check(model.check_status() == plan.check_status && config.tenant[1].active_bank == 0,
          "refused switch recorded");
    config.tenant[0].enable = false;
    check(model.plan(software.epoch_switch(1), context).flip, "switch once tenant 0 is disabled");
    context.draining.assign(config.p().tenants, false);
    context.draining[0] = true;
    config.tenant[0].active_bank = 1;
    check(model.plan(software.epoch_switch(1), context).status == UpdateStatus::Config,
          "tenant 0's old bank claimed while it drains");
  }
}

}  // namespace

int main() {
  test_keys();
  test_hash();
  test_formats();
  test_trie();
  test_trie_lengths();
  for (uint64_t seed = 1; seed <= 3; ++seed) {
    random_tables(Build::Large, seed, 300, false, 8);
    random_tables(Build::Small, seed, 300, false, 6);
  }
  random_tables(Build::Large, 4, 200, true, 8);
  random_tables(Build::Small, 5, 200, true, 5);
  random_tables(Build::Small, 6, 600, false, 3);
  test_removal();
  test_read_counts();
  test_registers();
  test_isolation();
  test_scoreboard();
  test_updates();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
