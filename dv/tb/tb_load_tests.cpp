#include "tb_load_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

using swl::Key;
using swl::LookupRequest;
using swl::Route;

namespace {

constexpr uint64_t kWarmup = 4000;
constexpr int64_t kTarget = 24;
constexpr size_t kMostReads = 8;

// How one tenant's tables are drawn
struct Recipe {
  bool enabled = true;
  bool backlogged = true;
  double density = 0.25;  // chance of each filter bit beyond the routes' own
  // Eight slots a family, BUDGET B_MAX, regions of 8 words and no overflow
  // bucket, so that every lookup takes one round
  bool one_round = false;
};

bool placed(swl::AddStatus status) {
  return status == swl::AddStatus::Added || status == swl::AddStatus::AddedOverflow ||
         status == swl::AddStatus::Replaced;
}

bool reads_overflow(const swl::Prediction& prediction) {
  return std::any_of(prediction.reads.begin(), prediction.reads.end(),
                     [](const swl::BucketRead& read) { return read.overflow; });
}

// Primary buckets of every candidate up to the one that decides
std::multiset<uint64_t> needed_buckets(const swl::Prediction& prediction) {
  std::multiset<uint64_t> needed;
  for (const swl::Candidate& candidate : prediction.candidates) {
    if (!candidate.probed) break;
    needed.insert(candidate.address);
    if (candidate.outcome != swl::Outcome::Miss) break;
  }
  return needed;
}

// Tenants whose keys fall under a route with chance 0.6 and are random
// otherwise, so that a good part of the lookups finds no candidate
class MixedKeys : public BacklogSource {
 public:
  struct Counts {
    uint64_t lookups = 0;
    uint64_t readless = 0;
    uint64_t reads = 0;
    uint64_t beats = 0;
    uint64_t results = 0;
  };

  // A guarantee of zero gives every enabled tenant contexts in proportion
  // to its weight
  MixedKeys(Bench& bench, std::vector<uint32_t> weights, const std::vector<Recipe>& recipes,
            uint32_t guarantee = 0);

  LookupRequest next_request(unsigned tenant) override { return draw(tenant, rng); }
  LookupRequest draw(unsigned tenant, std::mt19937_64& source);
  void start();
  bool finish();

  // Backlogged tenants only
  uint64_t total(uint64_t Counts::*field) const;
  double cycles() const { return static_cast<double>(window_end - window_start); }
  uint64_t rready_low() const { return b.memory.rready_low_cycles - rready_low_start_; }
  uint64_t r_stalls() const { return b.memory.r_stall_cycles - r_stalls_start_; }

  std::vector<Counts> counts;
  std::vector<std::array<std::vector<Route>, 2>> routes;
  uint64_t r_beats = 0;

 private:
  void count_lookup(unsigned tenant, const LookupRecord& record) override;
  void count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) override;
  void count_read(const ArRecord& record, int tenant) override;
  void count_last_beat(unsigned id, uint64_t cycle) override;
  void sample() override;

  std::map<unsigned, unsigned> open_beats_;
  uint64_t rready_low_start_ = 0;
  uint64_t r_stalls_start_ = 0;
};

MixedKeys::MixedKeys(Bench& bench, std::vector<uint32_t> weights_in, const std::vector<Recipe>& recipes,
                     uint32_t guarantee)
    : BacklogSource(bench, std::move(weights_in), -1) {
  const unsigned tenants = b.tenants();
  const swl::BuildParams& p = b.params;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  counts.assign(tenants, Counts{});
  routes.resize(tenants);
  for (unsigned t = 0; t < tenants; t++) backlogged[t] = recipes[t].enabled && recipes[t].backlogged;

  swl::RandomConfigOptions options;
  options.v4_slots = 8;
  options.v6_slots = 8;
  options.table_log2 = 8;
  options.budget = 4;
  swl::Config config = swl::random_config(b.build, rng(), options);

  // Contexts
  uint64_t weight_sum = 0;
  for (unsigned t = 0; t < tenants; t++) {
    if (recipes[t].enabled) weight_sum += std::max(weights[t], 1u);
  }
  for (unsigned t = 0; t < tenants; t++) {
    swl::TenantConfig& tc = config.tenant[t];
    tc.enable = recipes[t].enabled;
    tc.weight = weights[t];
    tc.shared_max = 0;
    uint64_t share = std::max<uint64_t>(1, p.contexts * std::max(weights[t], 1u) / std::max<uint64_t>(weight_sum, 1));
    tc.guarantee = !tc.enable ? 0 : guarantee ? guarantee : static_cast<uint32_t>(share);
  }

  // Slots, tables of 64 to 256 buckets and regions of 1 to 8 words
  for (unsigned t = 0; t < tenants; t++) {
    swl::TenantConfig& tc = config.tenant[t];
    swl::BankConfig& bank = tc.bank[0];
    const bool one_round = recipes[t].one_round;
    bank.budget = one_round ? p.budget_max : 4;
    for (unsigned f = 0; f < 2; f++) {
      swl::FamilyConfig& fc = bank.family[f];
      const unsigned slots = one_round ? 8 : 4 + static_cast<unsigned>(rng() % 5);
      for (unsigned slot = slots; slot < swl::kMaxSlots; slot++) fc.lengths[slot] = swl::kLenUnused;
      if (one_round) {
        // A very short length is a candidate for most keys, and then no
        // key would be left without a read, so lengths start at 8 (IPv4)
        // and 16 (IPv6)
        const unsigned shortest = f == swl::kFamilyV4 ? 8 : 16;
        std::vector<unsigned> lengths;
        for (unsigned length = shortest; length <= (f == swl::kFamilyV4 ? 32u : 128u); length++) {
          lengths.push_back(length);
        }
        std::shuffle(lengths.begin(), lengths.end(), rng);
        lengths.resize(slots);
        std::sort(lengths.begin(), lengths.end(), std::greater<unsigned>());
        for (unsigned slot = 0; slot < slots; slot++) fc.lengths[slot] = static_cast<uint8_t>(lengths[slot]);
      }
      fc.table_log2 = one_round ? 8 : 6 + static_cast<unsigned>(rng() % 3);
      fc.table_base = tc.window_base + f * (uint64_t{64} << 8);
      fc.region_log2 = one_round ? 3 : static_cast<unsigned>(rng() % 4);
    }
    tc.bank[1] = bank;
  }
  for (unsigned t = 0; t < tenants; t++) {
    if (!recipes[t].enabled) continue;
    for (const std::string& failure : swl::check_bank(config, t, 0)) {
      b.checks.fail("tenant %u configuration: %s", t, failure.c_str());
    }
  }
  b.reset();
  b.use_config(config);

  // 30 to 60 routes a tenant
  for (unsigned t = 0; t < tenants; t++) {
    if (!recipes[t].enabled) continue;
    const unsigned count = 30 + static_cast<unsigned>(rng() % 31);
    for (unsigned i = 0; i < count; i++) {
      Route route = swl::random_route(b.config, t, static_cast<unsigned>(rng() % 2), rng);
      swl::AddStatus status = b.tables->add(route);
      if (recipes[t].one_round && status == swl::AddStatus::AddedOverflow) {
        b.tables->remove(route);
        continue;
      }
      if (placed(status)) routes[t][route.family].push_back(route);
    }
  }

  // Empty overflow buckets in the upper half of the window, linked from up
  // to half of the primary buckets
  for (unsigned t = 0; t < tenants; t++) {
    if (!recipes[t].enabled || recipes[t].one_round) continue;
    const swl::TenantConfig& tc = b.config.tenant[t];
    const double linked = 0.5 * uniform(rng);
    uint64_t spare = tc.window_base + (uint64_t{1} << (tc.window_log2 - 1));
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = tc.bank[0].family[f];
      for (uint64_t i = 0; i < (uint64_t{1} << fc.table_log2); i++) {
        uint64_t address = fc.table_base + 64 * i;
        if (swl::get_header(b.tables->memory().read(address)).overflow_valid) continue;
        if (uniform(rng) >= linked) continue;
        b.tables->link(address, spare);
        spare += 64;
      }
    }
  }

  // Filter words: the routes' bits and each other bit at the density
  for (unsigned t = 0; t < tenants; t++) {
    if (!recipes[t].enabled) continue;
    const swl::BankConfig& bank = b.config.tenant[t].bank[0];
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = bank.family[f];
      for (unsigned slot = 0; slot < fc.valid_slots(); slot++) {
        for (unsigned w = 0; w < (1u << fc.region_log2); w++) {
          const unsigned index = fc.region_base + w;
          uint64_t word = b.tables->filters().word(slot, index);
          for (unsigned bit = 0; bit < 64; bit++) {
            if (uniform(rng) < recipes[t].density) word |= uint64_t{1} << bit;
          }
          b.tables->filters().set_word(slot, index, word);
        }
      }
    }
  }
}

LookupRequest MixedKeys::draw(unsigned tenant, std::mt19937_64& source) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  unsigned family = static_cast<unsigned>(source() % 2);
  const std::vector<Route>& list = routes[tenant][family];
  Key key = !list.empty() && uniform(source) < 0.6 ? swl::random_key_under(list[source() % list.size()], source)
                                                   : swl::random_key(family, source);
  return b.request(tenant, family, key);
}

void MixedKeys::start() {
  b.program();
  b.memory.options = MemoryOptions{};
  b.memory.options.latency_min = 200;
  b.memory.options.latency_max = 400;
  start_sources();
}

bool MixedKeys::finish() {
  b.env.tick = nullptr;
  for (unsigned t = 0; t < b.tenants(); t++) {
    size_t pending = b.scoreboard->pending(t);
    if (pending > b.credits.counter(t)) b.credits.grant(t, static_cast<unsigned>(pending - b.credits.counter(t)));
  }
  bool done = b.drain();
  if (done) {
    b.check_read_totals();
    b.check_err_status();
  }
  return done;
}

uint64_t MixedKeys::total(uint64_t Counts::*field) const {
  uint64_t sum = 0;
  for (unsigned t = 0; t < counts.size(); t++) {
    if (backlogged[t]) sum += counts[t].*field;
  }
  return sum;
}

void MixedKeys::count_lookup(unsigned tenant, const LookupRecord& record) {
  Counts& c = counts[tenant];
  c.lookups++;
  c.reads += record.prediction.reads.size();
  if (record.prediction.reads.empty()) c.readless++;
}

void MixedKeys::count_result(unsigned tenant, std::optional<uint64_t>) { counts[tenant].results++; }

void MixedKeys::count_read(const ArRecord& record, int tenant) {
  if (tenant >= 0 && in_window(record.cycle)) counts[tenant].beats += record.beats;
  open_beats_[record.id] = record.beats;
}

void MixedKeys::count_last_beat(unsigned id, uint64_t cycle) {
  auto it = open_beats_.find(id);
  if (it == open_beats_.end()) return;
  if (in_window(cycle)) r_beats += it->second;
  open_beats_.erase(it);
}

void MixedKeys::sample() {
  if (b.env.cycle() != window_start) return;
  rready_low_start_ = b.memory.rready_low_cycles;
  r_stalls_start_ = b.memory.r_stall_cycles;
}

double per(uint64_t count, uint64_t of) {
  return of ? static_cast<double>(count) / static_cast<double>(of) : 0.0;
}

// Shares and lookup rate

void mixed_shares(Bench& b, const std::string& name, const std::vector<uint32_t>& weights) {
  MixedKeys mix(b, weights, std::vector<Recipe>(b.tenants()));
  mix.start();
  mix.run(kWarmup, 100000);

  const uint64_t beats = mix.total(&MixedKeys::Counts::beats);
  b.checks.check(beats > 0, "%s: no reads in the measurement window", name.c_str());
  double low = 2.0;
  double high = 0.0;
  std::string ratios;
  for (unsigned t = 0; t < b.tenants(); t++) {
    const MixedKeys::Counts& c = mix.counts[t];
    double share = per(c.beats, beats);
    double ratio = share / mix.weight_share(t);
    low = std::min(low, ratio);
    high = std::max(high, ratio);
    char text[24];
    std::snprintf(text, sizeof text, " %u:%.3f", t, ratio);
    ratios += text;
    b.checks.note("%s: tenant %2u weight %3u, %3u contexts, %.3f reads a lookup, %.3f without a read, %llu beats, "
                  "beat share over weight share %.3f", name.c_str(), t, mix.weights[t],
                  b.config.tenant[t].guarantee, per(c.reads, c.lookups), per(c.readless, c.lookups),
                  static_cast<unsigned long long>(c.beats), ratio);
    b.checks.check(ratio >= 0.95 && ratio <= 1.05,
                   "%s: tenant %u weight %u has %.4f of the read beats, weight share %.4f, ratio %.3f outside "
                   "0.95 to 1.05", name.c_str(), t, mix.weights[t], share, mix.weight_share(t), ratio);
  }

  const uint64_t lookups = mix.total(&MixedKeys::Counts::lookups);
  const double mean_reads = per(mix.total(&MixedKeys::Counts::reads), lookups);
  const double rate = static_cast<double>(mix.total(&MixedKeys::Counts::results)) / mix.cycles();
  const double bound = memory_bound(b, mean_reads);
  b.checks.check(rate >= 0.9 * bound, "%s: %.3f lookups per cycle, %.1f%% of the memory bound %.3f, under 90%%",
                 name.c_str(), rate, 100.0 * rate / bound, bound);
  b.checks.note("%s: beat share over weight share from %.3f to %.3f, target 0.95 to 1.05;%s", name.c_str(), low,
                high, ratios.c_str());
  b.checks.note("%s: %.3f lookups per cycle, bound %.3f (%.1f%%), target 90%%; %.3f reads a lookup, %.1f%% of the "
                "lookups without a read", name.c_str(), rate, bound, 100.0 * rate / bound, mean_reads,
                100.0 * per(mix.total(&MixedKeys::Counts::readless), lookups));
  b.checks.note("%s: %llu cycles with RREADY low and %llu with RVALID high and RREADY low in %.0f cycles",
                name.c_str(), static_cast<unsigned long long>(mix.rready_low()),
                static_cast<unsigned long long>(mix.r_stalls()), mix.cycles());
  mix.finish();
}

}  // namespace

void test_fairness_mixed(Bench& b) {
  const unsigned tenants = b.tenants();
  std::vector<uint32_t> weights(tenants, 1);
  mixed_shares(b, "equal weights", weights);
  for (unsigned t = 0; t < tenants; t++) weights[t] = 1 + t % 4;
  mixed_shares(b, "weights 1 to 4", weights);
  for (uint32_t& weight : weights) weight = static_cast<uint32_t>(b.env.range(40, 255));
  mixed_shares(b, "weights 40 to 255", weights);
}

// Tenant 0 sends one lookup at a time while the others are backlogged. Its
// block time is the sparse_service measure: request handshake to the AR of
// the needed read that returned last, plus that read's last beat to result
// TVALID, plus the cycles between them in which a needed beat was held by
// RREADY low. The small build's R channel takes two beats a read, so there
// only lookups of up to four needed reads are held to 24 cycles.
void test_latency_mixed(Bench& b) {
  const unsigned tenants = b.tenants();
  const size_t checked_reads = b.params.beats_per_bucket > 1 ? 4 : kMostReads;
  std::vector<Recipe> recipes(tenants);
  recipes[0].backlogged = false;
  recipes[0].one_round = true;
  MixedKeys mix(b, std::vector<uint32_t>(tenants, 1), recipes);

  // Keys false at 1 to 8 lengths give the long lookups, which the mixed
  // keys alone give too seldom. A few of them per count keep the filter
  // words from filling up, which would leave no key without a candidate.
  std::mt19937_64 rng(b.env.rng()());
  std::vector<LookupRequest> drawn;
  for (unsigned count = 1; count <= kMostReads; count++) {
    for (unsigned i = 0; i < 4; i++) {
      unsigned family = static_cast<unsigned>(rng() % 2);
      const swl::FamilyConfig& fc = b.config.tenant[0].bank[0].family[family];
      std::vector<unsigned> lengths;
      for (unsigned slot = 0; slot < b.params.banks; slot++) {
        if (fc.lengths[slot] != swl::kLenUnused) lengths.push_back(fc.lengths[slot]);
      }
      std::shuffle(lengths.begin(), lengths.end(), rng);
      lengths.resize(std::min<size_t>(count, lengths.size()));
      Key key = swl::random_key(family, rng);
      for (unsigned length : lengths) b.tables->inject_false_positive(0, family, key, length);
      drawn.push_back(b.request(0, family, key));
    }
  }
  for (unsigned i = 0; i < 3000; i++) drawn.push_back(mix.draw(0, rng));

  // Sorted by needed reads once every filter bit is in place
  std::vector<std::vector<LookupRequest>> keys(kMostReads + 1);
  for (const LookupRequest& request : drawn) {
    swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    size_t needed = needed_buckets(prediction).size();
    if (prediction.dropped || reads_overflow(prediction) || needed > kMostReads) continue;
    keys[needed].push_back(request);
  }
  std::vector<size_t> present;
  for (size_t count = 0; count <= kMostReads; count++) {
    if (b.checks.check(!keys[count].empty(), "no key of tenant 0 with %zu needed reads", count)) {
      present.push_back(count);
    }
  }
  mix.start();

  struct Read {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t ar = 0;
    uint64_t latency = 0;  // drawn, plus one cycle a beat after the first
    uint64_t last_beat = 0;
    std::vector<uint64_t> stalls;
  };
  struct Lookup {
    uint64_t accept = 0;
    std::multiset<uint64_t> needed;
    std::vector<Read> reads;
  };
  struct Worst {
    size_t lookups = 0;
    int64_t own = 0;
    int64_t full = 0;
    size_t over = 0;
  };
  Lookup current;
  bool in_flight = false;
  uint64_t next_send = 0;
  std::map<size_t, Worst> by_needed;

  mix.on_tick = [&] {
    if (in_flight || present.empty() || b.env.cycle() < next_send) return;
    const std::vector<LookupRequest>& pool = keys[present[rng() % present.size()]];
    LookupRequest request = pool[rng() % pool.size()];
    request.tag = b.next_tag++;
    swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    current = Lookup{};
    current.needed = needed_buckets(prediction);
    b.send(request);
    in_flight = true;
  };
  mix.on_accept = [&](const LookupRecord& record, uint64_t cycle) {
    if (record.request.tenant == 0) current.accept = cycle;
  };
  mix.on_ar = [&](const ArRecord& record, int tenant) {
    if (tenant != 0) return;
    Read read;
    read.id = record.id;
    read.address = record.address;
    read.ar = record.cycle;
    read.latency = record.latency + record.beats - 1;
    current.reads.push_back(read);
  };
  mix.on_beat = [&](unsigned id, bool last, uint64_t cycle) {
    if (!last || !in_flight) return;
    for (Read& read : current.reads) {
      if (read.id == id && !read.last_beat) read.last_beat = cycle;
    }
  };
  b.memory.on_stall = [&](unsigned id, uint64_t, uint64_t cycle) {
    if (!in_flight) return;
    for (Read& read : current.reads) {
      if (read.id == id && !read.last_beat) read.stalls.push_back(cycle);
    }
  };
  mix.on_result = [&](uint64_t word, uint64_t cycle) {
    if (((word >> 16) & 0xF) != 0) return;
    in_flight = false;
    next_send = cycle + b.env.range(1, 40);
    if (!mix.in_window(current.accept)) return;
    const uint64_t valid = b.results.first_valid_cycle;
    const size_t needed = current.needed.size();
    Worst& worst = by_needed[needed];

    if (needed == 0) {
      int64_t own = static_cast<int64_t>(valid - current.accept);
      worst.own = worst.lookups++ ? std::max(worst.own, own) : own;
      worst.full = worst.own;
      worst.over += own > kTarget;
      b.checks.check(own <= kTarget, "tenant 0 lookup without a read: request at cycle %llu, result TVALID at %llu, "
                     "%lld cycles, limit %lld", static_cast<unsigned long long>(current.accept),
                     static_cast<unsigned long long>(valid), static_cast<long long>(own),
                     static_cast<long long>(kTarget));
      return;
    }

    // The needed read whose last beat came last, and the one whose memory
    // latency would end last
    std::multiset<uint64_t> unmatched = current.needed;
    std::vector<const Read*> needed_reads;
    const Read* last = nullptr;
    const Read* ends_last = nullptr;
    for (const Read& read : current.reads) {
      auto it = unmatched.find(read.address);
      if (it == unmatched.end() || !read.last_beat) continue;
      unmatched.erase(it);
      needed_reads.push_back(&read);
      if (!last || read.last_beat > last->last_beat) last = &read;
      if (!ends_last || read.ar + read.latency > ends_last->ar + ends_last->latency) ends_last = &read;
    }
    if (!b.checks.check(unmatched.empty() && last, "tenant 0 lookup accepted at cycle %llu: %zu of its %zu needed "
                        "reads not seen", static_cast<unsigned long long>(current.accept), unmatched.size(),
                        needed)) {
      return;
    }

    int64_t to_ar = static_cast<int64_t>(last->ar - current.accept);
    int64_t to_result = static_cast<int64_t>(valid - last->last_beat);
    int64_t stalled = 0;
    for (const Read* read : needed_reads) {
      stalled += std::count_if(read->stalls.begin(), read->stalls.end(),
                               [&](uint64_t at) { return at >= last->ar && at < last->last_beat; });
    }
    int64_t own = to_ar + to_result + stalled;
    int64_t full = static_cast<int64_t>(valid - current.accept) - static_cast<int64_t>(ends_last->latency);
    worst.own = worst.lookups ? std::max(worst.own, own) : own;
    worst.full = worst.lookups++ ? std::max(worst.full, full) : full;
    worst.over += own > kTarget;
    if (needed > checked_reads) return;
    b.checks.check(own <= kTarget, "tenant 0 lookup of %zu needed reads (%zu made): request at cycle %llu, last "
                   "needed AR at %llu, its last R beat at %llu, result TVALID at %llu, %lld cycles of a needed beat "
                   "held by RREADY low: %lld cycles of the block's own, limit %lld", needed, current.reads.size(),
                   static_cast<unsigned long long>(current.accept), static_cast<unsigned long long>(last->ar),
                   static_cast<unsigned long long>(last->last_beat), static_cast<unsigned long long>(valid),
                   static_cast<long long>(stalled), static_cast<long long>(own), static_cast<long long>(kTarget));
  };

  mix.run(kWarmup, 100000);
  b.memory.on_stall = nullptr;

  size_t measured = 0;
  int64_t worst_own = 0;
  std::string table;
  for (const auto& [needed, worst] : by_needed) {
    measured += worst.lookups;
    if (needed <= checked_reads) worst_own = std::max(worst_own, worst.own);
    char text[96];
    std::snprintf(text, sizeof text, "%s%zu reads %lld (%zu, %zu over 24, %lld by the full measure)",
                  table.empty() ? "" : "; ", needed, static_cast<long long>(worst.own), worst.lookups, worst.over,
                  static_cast<long long>(worst.full));
    table += text;
  }
  for (size_t count : present) {
    b.checks.check(by_needed.count(count) > 0, "no tenant 0 lookup of %zu needed reads measured", count);
  }
  b.checks.note("tenant 0: %lld cycles of the block's own at worst over the lookups of up to %zu needed reads, "
                "limit %lld; %zu lookups measured", static_cast<long long>(worst_own), checked_reads,
                static_cast<long long>(kTarget), measured);
  b.checks.note("tenant 0 at worst by needed reads (lookups, lookups over 24, worst less the memory latency as "
                "drawn): %s", table.c_str());
  if (checked_reads < kMostReads) {
    for (const auto& [needed, worst] : by_needed) {
      if (needed <= checked_reads) continue;
      b.checks.note("tenant 0, %zu needed reads, not checked: %lld cycles at worst against a fixed path of %zu",
                    needed, static_cast<long long>(worst.own), 15 + 2 * needed);
    }
  }

  const uint64_t lookups = mix.total(&MixedKeys::Counts::lookups);
  const double mean_reads = per(mix.total(&MixedKeys::Counts::reads), lookups);
  const double rate = static_cast<double>(mix.total(&MixedKeys::Counts::results)) / mix.cycles();
  const double bound = memory_bound(b, mean_reads);
  b.checks.note("%u tenants backlogged at %.3f lookups per cycle, bound %.3f (%.1f%%), %.3f reads a lookup, %.1f%% "
                "of the lookups without a read", tenants - 1, rate, bound, 100.0 * rate / bound, mean_reads,
                100.0 * per(mix.total(&MixedKeys::Counts::readless), lookups));
  b.checks.note("%llu cycles with RREADY low and %llu with RVALID high and RREADY low in the window",
                static_cast<unsigned long long>(mix.rready_low()), static_cast<unsigned long long>(mix.r_stalls()));
  mix.finish();
}

// Tenant 0 sends GUARANTEE + 4 lookups at once whenever it has had nothing
// outstanding for 150 to 600 cycles. Contexts are not visible at the ports,
// so the notes count lookups from request handshake to result, which also
// counts those still waiting in the ingress queue.
void test_fairness_bursty(Bench& b) {
  const unsigned tenants = b.tenants();
  const unsigned group = 4;
  const uint32_t guarantee = 64;
  const unsigned burst = guarantee + 4;
  std::vector<Recipe> recipes(tenants);
  for (unsigned t = group; t < tenants; t++) recipes[t].enabled = false;
  recipes[0].backlogged = false;
  recipes[0].density = 0.45;
  MixedKeys mix(b, std::vector<uint32_t>(tenants, 1), recipes, guarantee);
  mix.start();

  std::vector<uint64_t> accepted(group, 0);
  std::vector<uint64_t> results(group, 0);
  std::vector<uint64_t> open_sum(group, 0);
  std::vector<uint64_t> full_cycles(group, 0);
  uint64_t sent = 0;
  uint64_t idle_since = b.env.cycle();
  uint64_t idle_gap = b.env.range(150, 600);
  uint64_t bursts = 0;

  mix.on_accept = [&](const LookupRecord& record, uint64_t) {
    if (record.request.tenant < group) accepted[record.request.tenant]++;
  };
  mix.on_result = [&](uint64_t word, uint64_t cycle) {
    unsigned t = (word >> 16) & 0xF;
    if (t >= group) return;
    results[t]++;
    if (t == 0 && results[0] == sent) {
      idle_since = cycle;
      idle_gap = b.env.range(150, 600);
    }
  };
  mix.on_tick = [&] {
    const uint64_t now = b.env.cycle();
    if (mix.in_window(now)) {
      for (unsigned t = 0; t < group; t++) {
        uint64_t open = accepted[t] - results[t];
        open_sum[t] += open;
        full_cycles[t] += open >= guarantee;
      }
    }
    if (results[0] != sent || now < idle_since + idle_gap) return;
    for (unsigned i = 0; i < burst; i++) b.send(mix.next_request(0));
    sent += burst;
    bursts += mix.in_window(now);
  };

  mix.run(kWarmup, 100000);

  uint64_t beats = 0;
  for (unsigned t = 0; t < group; t++) beats += mix.counts[t].beats;
  const uint64_t left = beats - mix.counts[0].beats;
  b.checks.check(left > 0, "no reads of tenants 1 to 3 in the measurement window");
  std::string ratios;
  for (unsigned t = 1; t < group; t++) {
    double share = per(mix.counts[t].beats, left);
    double ratio = share * (group - 1);
    char text[24];
    std::snprintf(text, sizeof text, " %u:%.3f", t, ratio);
    ratios += text;
    b.checks.check(ratio >= 0.95 && ratio <= 1.05,
                   "tenant %u has %.4f of the read beats that tenant 0 left, an equal third is %.4f, ratio %.3f "
                   "outside 0.95 to 1.05", t, share, 1.0 / (group - 1), ratio);
  }
  b.checks.note("beat share of tenants 1 to 3 over an equal third of the beats tenant 0 left:%s, target 0.95 to "
                "1.05", ratios.c_str());
  b.checks.note("tenant 0 has %.4f of all read beats in %llu bursts of %u lookups", per(mix.counts[0].beats, beats),
                static_cast<unsigned long long>(bursts), burst);
  for (unsigned t = 0; t < group; t++) {
    const MixedKeys::Counts& c = mix.counts[t];
    b.checks.note("tenant %u: %llu lookups, %.3f reads a lookup, %.3f without a read, %.1f lookups between request "
                  "handshake and result on average, %.3f of the cycles with %u or more", t,
                  static_cast<unsigned long long>(c.lookups), per(c.reads, c.lookups), per(c.readless, c.lookups),
                  static_cast<double>(open_sum[t]) / mix.cycles(), static_cast<double>(full_cycles[t]) / mix.cycles(),
                  guarantee);
  }
  b.checks.note("%.3f R beats a cycle, %llu cycles with RREADY low and %llu with RVALID high and RREADY low in "
                "%.0f cycles", static_cast<double>(mix.r_beats) / mix.cycles(),
                static_cast<unsigned long long>(mix.rready_low()), static_cast<unsigned long long>(mix.r_stalls()),
                mix.cycles());
  mix.finish();
}
