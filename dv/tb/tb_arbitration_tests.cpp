#include "tb_arbitration_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

using swl::Key;
using swl::LookupRequest;
using swl::Route;

namespace {

constexpr double kReadsLow = 1.1;
constexpr double kReadsHigh = 2.6;
constexpr unsigned kSampleLookups = 1500;

// Reads a lookup that the backlogged tenants' fits are spread over, in a
// random order unless the heaviest tenant is to make the fewest
struct ReadSpread {
  double low = kReadsLow;
  double high = kReadsHigh;
  bool heaviest_fewest = false;
};

bool placed(swl::AddStatus status) {
  return status == swl::AddStatus::Added || status == swl::AddStatus::AddedOverflow ||
         status == swl::AddStatus::Replaced;
}

// Backlogged tenants whose lookups differ in their reads. Each tenant has
// its own slot counts, table sizes and overflow links, and filter bits set
// beyond its routes' own at a density fitted on a sample of its lookups.
class Mix : public BacklogSource {
 public:
  struct Counts {
    uint64_t lookups = 0;
    uint64_t reads = 0;
    uint64_t false_reads = 0;
    uint64_t beats = 0;
    uint64_t results = 0;
    uint64_t lookup_cycles = 0;
    uint64_t reads_returned = 0;
    uint64_t read_cycles = 0;
  };
  struct Figures {
    double reads = 0;
    double false_reads = 0;
  };

  // The sparse tenant is not backlogged. It has BUDGET B_MAX, eight slots a
  // family, no overflow bucket and about six candidates a lookup. The
  // tenant to be loaded gets eight slots a family and 0.5 false-positive
  // reads a lookup, so that load() can raise them fourfold.
  Mix(Bench& bench, std::vector<uint32_t> weights, int sparse = -1, int loaded = -1, const ReadSpread& spread = {});

  // Reads and false-positive reads per lookup over the tenant's sample
  Figures figures(unsigned tenant) const;
  // Sets more filter bits until the tenant's false-positive reads per
  // lookup are factor times what they were; returns what they were
  double load(unsigned tenant, double factor);
  void start();
  LookupRequest next_request(unsigned tenant) override { return draw(tenant, rng); }
  bool finish();

  std::vector<Counts> counts;
  std::vector<double> density;
  std::vector<double> linked;

 private:
  struct FilterWord {
    unsigned bank;
    unsigned index;
    uint64_t routes;
    std::array<float, 64> draw;
  };
  LookupRequest draw(unsigned tenant, std::mt19937_64& source);
  void set_density(unsigned tenant, double value);
  void fit(unsigned tenant, double target, bool false_reads);
  void count_lookup(unsigned tenant, const LookupRecord& record) override;
  void count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) override;
  void count_read(const ArRecord& record, int tenant) override;
  void count_last_beat(unsigned id, uint64_t cycle) override;

  std::vector<std::array<std::vector<Route>, 2>> routes_;
  std::vector<std::vector<FilterWord>> words_;
  std::vector<std::vector<LookupRequest>> samples_;
  // Tenant and AR cycle of every read in flight, by ID
  std::map<unsigned, std::pair<int, uint64_t>> open_reads_;
};

Mix::Mix(Bench& bench, std::vector<uint32_t> weights_in, int sparse, int loaded, const ReadSpread& spread)
    : BacklogSource(bench, std::move(weights_in), sparse) {
  const unsigned tenants = b.tenants();
  const swl::BuildParams& p = b.params;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  counts.assign(tenants, Counts{});
  density.assign(tenants, 0.0);
  linked.assign(tenants, 0.0);
  routes_.resize(tenants);
  words_.resize(tenants);
  samples_.resize(tenants);

  swl::RandomConfigOptions options;
  options.v4_slots = 8;
  options.v6_slots = 8;
  options.table_log2 = 8;
  options.budget = 4;
  swl::Config config = swl::random_config(b.build, rng(), options);

  share_contexts(config);

  // Slots, tables of 64 to 256 buckets and regions of 4 or 8 words. Both
  // tables of a tenant fit below 32 KiB of its window.
  for (unsigned t = 0; t < tenants; t++) {
    swl::TenantConfig& tc = config.tenant[t];
    swl::BankConfig& bank = tc.bank[0];
    const bool alone = static_cast<int>(t) == sparse;
    const bool full = alone || static_cast<int>(t) == loaded;
    bank.budget = alone ? p.budget_max : 4;
    for (unsigned f = 0; f < 2; f++) {
      swl::FamilyConfig& fc = bank.family[f];
      const unsigned slots = full ? 8 : 4 + static_cast<unsigned>(rng() % 5);
      for (unsigned slot = slots; slot < swl::kMaxSlots; slot++) fc.lengths[slot] = swl::kLenUnused;
      fc.table_log2 = alone ? 8 : 6 + static_cast<unsigned>(rng() % 3);
      fc.table_base = tc.window_base + f * (uint64_t{64} << 8);
      fc.region_log2 = 2 + static_cast<unsigned>(rng() % 2);
    }
    tc.bank[1] = bank;
  }
  for (unsigned t = 0; t < tenants; t++) {
    for (const std::string& failure : swl::check_bank(config, t, 0)) {
      b.checks.fail("tenant %u configuration: %s", t, failure.c_str());
    }
  }
  b.reset();
  b.use_config(config);

  // 30 to 60 routes a tenant. A route of the sparse tenant that would need
  // an overflow bucket is taken out again.
  for (unsigned t = 0; t < tenants; t++) {
    const bool alone = static_cast<int>(t) == sparse;
    const unsigned count = 30 + static_cast<unsigned>(rng() % 31);
    for (unsigned i = 0; i < count; i++) {
      Route route = swl::random_route(b.config, t, static_cast<unsigned>(rng() % 2), rng);
      swl::AddStatus status = b.tables->add(route);
      if (alone && status == swl::AddStatus::AddedOverflow) {
        b.tables->remove(route);
        continue;
      }
      if (placed(status)) routes_[t][route.family].push_back(route);
    }
  }

  // Empty overflow buckets in the upper half of the window, linked from up
  // to half of a backlogged tenant's primary buckets
  for (unsigned t = 0; t < tenants; t++) {
    if (!backlogged[t]) continue;
    const swl::TenantConfig& tc = b.config.tenant[t];
    linked[t] = 0.5 * uniform(rng);
    uint64_t spare = tc.window_base + (uint64_t{1} << (tc.window_log2 - 1));
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = tc.bank[0].family[f];
      for (uint64_t i = 0; i < (uint64_t{1} << fc.table_log2); i++) {
        uint64_t address = fc.table_base + 64 * i;
        if (swl::get_header(b.tables->memory().read(address)).overflow_valid) continue;
        if (uniform(rng) >= linked[t]) continue;
        b.tables->link(address, spare);
        spare += 64;
      }
    }
  }

  // Filter words of every region with a draw per bit
  std::uniform_real_distribution<float> bit_draw(0.0f, 1.0f);
  for (unsigned t = 0; t < tenants; t++) {
    const swl::BankConfig& bank = b.config.tenant[t].bank[0];
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = bank.family[f];
      for (unsigned slot = 0; slot < fc.valid_slots(); slot++) {
        for (unsigned w = 0; w < (1u << fc.region_log2); w++) {
          FilterWord word;
          word.bank = slot;
          word.index = fc.region_base + w;
          word.routes = b.tables->filters().word(slot, word.index);
          for (float& value : word.draw) value = bit_draw(rng);
          words_[t].push_back(word);
        }
      }
    }
  }

  // Targets spread evenly over the spread's reads a lookup
  std::mt19937_64 sample_rng(rng());
  std::vector<unsigned> order;
  for (unsigned t = 0; t < tenants; t++) {
    for (unsigned i = 0; i < kSampleLookups; i++) samples_[t].push_back(draw(t, sample_rng));
    if (backlogged[t]) order.push_back(t);
  }
  order.erase(std::remove(order.begin(), order.end(), static_cast<unsigned>(loaded)), order.end());
  std::shuffle(order.begin(), order.end(), rng);

  // Density only adds reads, so a tenant can be held to the fewest only if
  // its routes' own filter bits already give it the fewest. That tenant
  // takes the largest weight and the low end.
  if (spread.heaviest_fewest && !order.empty()) {
    std::vector<double> own(tenants, 0.0);
    for (unsigned t : order) own[t] = figures(t).reads;
    auto fewest =
        std::min_element(order.begin(), order.end(), [&](unsigned x, unsigned y) { return own[x] < own[y]; });
    auto heaviest = std::max_element(order.begin(), order.end(),
                                     [&](unsigned x, unsigned y) { return weights[x] < weights[y]; });
    std::swap(weights[*fewest], weights[*heaviest]);
    std::iter_swap(order.begin(), fewest);
    share_contexts(b.config);
  }
  for (size_t rank = 0; rank < order.size(); rank++) {
    double step = order.size() > 1 ? static_cast<double>(rank) / static_cast<double>(order.size() - 1) : 0.5;
    fit(order[rank], spread.low + (spread.high - spread.low) * step, false);
  }
  if (sparse >= 0) fit(static_cast<unsigned>(sparse), 6.0, false);
  if (loaded >= 0) fit(static_cast<unsigned>(loaded), 0.5, true);
}

LookupRequest Mix::draw(unsigned tenant, std::mt19937_64& source) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  unsigned family = static_cast<unsigned>(source() % 2);
  const std::vector<Route>& list = routes_[tenant][family];
  Key key = !list.empty() && uniform(source) < 0.9 ? swl::random_key_under(list[source() % list.size()], source)
                                                   : swl::random_key(family, source);
  return b.request(tenant, family, key);
}

Mix::Figures Mix::figures(unsigned tenant) const {
  Figures sum;
  for (const LookupRequest& request : samples_[tenant]) {
    swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    sum.reads += static_cast<double>(prediction.reads.size());
    sum.false_reads += swl::false_positive_reads(prediction);
  }
  double count = std::max<double>(1.0, static_cast<double>(samples_[tenant].size()));
  return {sum.reads / count, sum.false_reads / count};
}

void Mix::set_density(unsigned tenant, double value) {
  density[tenant] = value;
  for (const FilterWord& word : words_[tenant]) {
    uint64_t extra = 0;
    for (unsigned bit = 0; bit < 64; bit++) {
      if (word.draw[bit] < value) extra |= uint64_t{1} << bit;
    }
    b.tables->filters().set_word(word.bank, word.index, word.routes | extra);
  }
}

// Reads only grow with the density, so bisection finds it
void Mix::fit(unsigned tenant, double target, bool false_reads) {
  double low = 0.0;
  double high = 1.0;
  for (unsigned step = 0; step < 12; step++) {
    double middle = 0.5 * (low + high);
    set_density(tenant, middle);
    Figures now = figures(tenant);
    ((false_reads ? now.false_reads : now.reads) < target ? low : high) = middle;
  }
  set_density(tenant, high);
}

double Mix::load(unsigned tenant, double factor) {
  double before = figures(tenant).false_reads;
  fit(tenant, factor * before, true);
  return before;
}

void Mix::start() {
  b.program();
  b.memory.options = MemoryOptions{};
  b.memory.options.latency_min = 200;
  b.memory.options.latency_max = 400;
  start_sources();
}

void Mix::count_lookup(unsigned tenant, const LookupRecord& record) {
  Counts& c = counts[tenant];
  c.lookups++;
  c.reads += record.prediction.reads.size();
  c.false_reads += swl::false_positive_reads(record.prediction);
}

void Mix::count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) {
  if (!lookup_cycles) return;
  counts[tenant].results++;
  counts[tenant].lookup_cycles += *lookup_cycles;
}

void Mix::count_read(const ArRecord& record, int tenant) {
  if (tenant >= 0 && in_window(record.cycle)) counts[tenant].beats += record.beats;
  open_reads_[record.id] = {tenant, record.cycle};
}

void Mix::count_last_beat(unsigned id, uint64_t cycle) {
  auto it = open_reads_.find(id);
  if (it == open_reads_.end()) return;
  auto [tenant, ar] = it->second;
  open_reads_.erase(it);
  if (tenant < 0 || !in_window(cycle)) return;
  counts[tenant].reads_returned++;
  counts[tenant].read_cycles += cycle - ar;
}

bool Mix::finish() {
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

// Weight shares

// Every backlogged tenant's share of the AR beats over its weight share
void share_case(Bench& b, const std::string& name, const std::vector<uint32_t>& weights, int loaded = -1,
                const ReadSpread& spread = {}, uint32_t update_weight = 1) {
  Mix mix(b, weights, -1, loaded, spread);
  double unloaded = loaded >= 0 ? mix.load(static_cast<unsigned>(loaded), 4.5) : 0.0;
  b.config.update_weight = update_weight;
  mix.start();
  mix.run(4000, 100000);

  uint64_t beats = 0;
  for (const Mix::Counts& c : mix.counts) beats += c.beats;
  b.checks.check(beats > 0, "%s: no reads in the measurement window", name.c_str());
  double low = 2.0;
  double high = 0.0;
  for (unsigned t = 0; t < b.tenants(); t++) {
    const Mix::Counts& c = mix.counts[t];
    double lookups = std::max<double>(1.0, static_cast<double>(c.lookups));
    double share = beats ? static_cast<double>(c.beats) / static_cast<double>(beats) : 0.0;
    double ratio = share / mix.weight_share(t);
    low = std::min(low, ratio);
    high = std::max(high, ratio);
    double latency = c.results ? static_cast<double>(c.lookup_cycles) / static_cast<double>(c.results) : 0.0;
    double open = static_cast<double>(c.lookup_cycles) / static_cast<double>(mix.window_end - mix.window_start);
    double read_time =
        c.reads_returned ? static_cast<double>(c.read_cycles) / static_cast<double>(c.reads_returned) : 0.0;
    b.checks.note("%s: tenant %2u weight %3u, %.3f reads and %.3f false-positive reads a lookup, %u contexts, "
                  "%.0f cycles a lookup, %.1f lookups open, %.0f cycles from AR to last beat, %llu beats, "
                  "beat share over weight share %.3f", name.c_str(), t, mix.weights[t], c.reads / lookups,
                  c.false_reads / lookups, b.config.tenant[t].guarantee, latency, open, read_time,
                  static_cast<unsigned long long>(c.beats), ratio);
    b.checks.check(ratio >= 0.95 && ratio <= 1.05,
                   "%s: tenant %u weight %u (%.3f reads a lookup) has %.4f of the beats, weight share %.4f, "
                   "ratio %.3f outside 0.95 to 1.05", name.c_str(), t, mix.weights[t], c.reads / lookups, share,
                   mix.weight_share(t), ratio);
  }
  b.checks.note("%s: beat share over weight share from %.3f to %.3f, target 0.95 to 1.05", name.c_str(), low, high);

  // The loaded tenant must show four times its own false positives
  if (loaded >= 0) {
    const Mix::Counts& c = mix.counts[loaded];
    double now = c.lookups ? static_cast<double>(c.false_reads) / static_cast<double>(c.lookups) : 0.0;
    double factor = unloaded > 0 ? now / unloaded : 0.0;
    b.checks.check(factor >= 4.0, "%s: tenant %d has %.3f false-positive reads a lookup, %.2f times its %.3f "
                   "before the load, expected at least 4", name.c_str(), loaded, now, factor, unloaded);
    b.checks.note("%s: tenant %d loaded from %.3f to %.3f false-positive reads a lookup (%.2f times)", name.c_str(),
                  loaded, unloaded, now, factor);
  }
  mix.finish();
}

}  // namespace

void test_fairness_weights(Bench& b) {
  std::vector<uint32_t> weights;
  for (unsigned t = 0; t < b.tenants(); t++) weights.push_back(1 + t % 4);
  share_case(b, "weights 1 to 4", weights);
  share_case(b, "equal weights", std::vector<uint32_t>(b.tenants(), 1));
}

void test_fairness_large_weights(Bench& b) {
  std::vector<uint32_t> weights(b.tenants(), 250);
  share_case(b, "weight 250", weights);
  share_case(b, "weight 250, tenant 0 loaded", weights, 0);
  for (uint32_t& weight : weights) weight = static_cast<uint32_t>(b.env.range(40, 255));
  share_case(b, "weights 40 to 255", weights);
}

// The heaviest tenant makes the fewest reads a lookup, so its guarantee must
// carry the most lookups at once. With four tenants one weight is drawn for
// all and tenant 0 is loaded instead.
void test_fairness_heavy(Bench& b) {
  const unsigned tenants = b.tenants();
  ReadSpread spread;
  spread.low = 0.94;
  spread.high = 2.45;
  spread.heaviest_fewest = tenants > 4;

  // Each draw starts from its own seed, so that a change in the design
  // leaves the later draws' weights and tables as they were. The small
  // build fails on fewer draws and runs faster, so it runs more of them.
  const uint64_t base = b.env.rng()();
  const unsigned draws = tenants > 4 ? 3 : 6;
  for (unsigned draw = 1; draw <= draws; draw++) {
    b.env.rng().seed(base + draw);
    const uint32_t update_weight = b.env.range(0, 1) ? 255 : 0;
    std::vector<uint32_t> weights(tenants);
    std::string name = "draw " + std::to_string(draw);
    if (tenants > 4) {
      for (uint32_t& weight : weights) weight = static_cast<uint32_t>(b.env.range(40, 255));
      name += ", heaviest with fewest reads";
      b.checks.note("%s: UPDATE_WEIGHT %u", name.c_str(), update_weight);
      share_case(b, name, weights, -1, spread, update_weight);
    } else {
      std::fill(weights.begin(), weights.end(), static_cast<uint32_t>(b.env.range(64, 255)));
      name += ", weight " + std::to_string(weights[0]) + ", tenant 0 loaded";
      b.checks.note("%s: UPDATE_WEIGHT %u", name.c_str(), update_weight);
      share_case(b, name, weights, 0, spread, update_weight);
    }
  }
}

// Early service

// The last tenant sends one lookup at a time after an idle gap while the
// others are backlogged. Each of its lookups of up to eight needed reads
// must keep the block's own time (request handshake to the AR of the last
// needed read, plus that read's last R beat to result TVALID) within 24
// cycles. A cycle in which a beat of a needed read is presented with RREADY
// low is the block's, as the latency measure of the interface specification
// ("Performance targets") counts it, so such cycles between the AR and the
// last beat of that read are added to the block's time.
void test_sparse_service(Bench& b) {
  const unsigned sparse = b.tenants() - 1;
  Mix mix(b, std::vector<uint32_t>(b.tenants(), 1), static_cast<int>(sparse));
  mix.start();

  struct Read {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t ar = 0;
    uint64_t last_beat = 0;
    std::vector<uint64_t> stalls;
  };
  struct Lookup {
    uint64_t accept = 0;
    std::multiset<uint64_t> needed;
    std::vector<Read> reads;
  };
  Lookup current;
  bool in_flight = false;
  uint64_t next_send = 0;
  std::vector<int64_t> own_times;
  std::map<size_t, std::pair<size_t, int64_t>> by_needed;

  mix.on_tick = [&] {
    if (in_flight || b.env.cycle() < next_send) return;
    for (unsigned attempt = 0; attempt < 1000; attempt++) {
      LookupRequest request = mix.next_request(sparse);
      swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
      bool overflow = std::any_of(prediction.reads.begin(), prediction.reads.end(),
                                  [](const swl::BucketRead& read) { return read.overflow; });
      if (prediction.reads.empty() || overflow) continue;
      current = Lookup{};
      for (const swl::Candidate& candidate : prediction.candidates) {
        if (!candidate.probed) break;
        current.needed.insert(candidate.address);
        if (candidate.outcome != swl::Outcome::Miss) break;
      }
      b.send(request);
      in_flight = true;
      return;
    }
  };
  mix.on_accept = [&](const LookupRecord& record, uint64_t cycle) {
    if (record.request.tenant == sparse) current.accept = cycle;
  };
  mix.on_ar = [&](const ArRecord& record, int tenant) {
    if (tenant != static_cast<int>(sparse)) return;
    Read read;
    read.id = record.id;
    read.address = record.address;
    read.ar = record.cycle;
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
    if (((word >> 16) & 0xF) != sparse) return;
    in_flight = false;
    next_send = cycle + b.env.range(100, 300);
    if (!mix.in_window(current.accept)) return;

    // The needed read whose last beat came last
    std::multiset<uint64_t> unmatched = current.needed;
    std::vector<const Read*> needed_reads;
    const Read* last = nullptr;
    for (const Read& read : current.reads) {
      auto it = unmatched.find(read.address);
      if (it == unmatched.end()) continue;
      unmatched.erase(it);
      needed_reads.push_back(&read);
      if (!last || read.last_beat > last->last_beat) last = &read;
    }
    if (!b.checks.check(unmatched.empty() && last && last->last_beat,
                        "tenant %u lookup accepted at cycle %llu: %zu of its needed reads not seen", sparse,
                        static_cast<unsigned long long>(current.accept), unmatched.size())) {
      return;
    }

    uint64_t valid = b.results.first_valid_cycle;
    int64_t to_ar = static_cast<int64_t>(last->ar - current.accept);
    int64_t to_result = static_cast<int64_t>(valid - last->last_beat);
    int64_t stalled = 0;
    for (const Read* read : needed_reads) {
      stalled += std::count_if(read->stalls.begin(), read->stalls.end(),
                               [&](uint64_t at) { return at >= last->ar && at < last->last_beat; });
    }
    int64_t own = to_ar + to_result + stalled;
    size_t needed = current.needed.size();
    own_times.push_back(own);
    auto& [lookups, worst] = by_needed[needed];
    worst = lookups++ ? std::max(worst, own) : own;
    if (needed > 8) return;
    b.checks.check(own <= 24, "tenant %u lookup of %zu needed reads (%zu made): request at cycle %llu, last needed "
                   "AR at %llu, its last R beat at %llu, result TVALID at %llu, %lld cycles of a needed beat held by "
                   "RREADY low: %lld cycles of the block's own, limit 24", sparse, needed, current.reads.size(),
                   static_cast<unsigned long long>(current.accept), static_cast<unsigned long long>(last->ar),
                   static_cast<unsigned long long>(last->last_beat), static_cast<unsigned long long>(valid),
                   static_cast<long long>(stalled), static_cast<long long>(own));
  };

  mix.run(4000, 100000);
  b.memory.on_stall = nullptr;
  b.checks.check(own_times.size() >= 50, "only %zu lookups of tenant %u measured", own_times.size(), sparse);
  int64_t worst = own_times.empty() ? 0 : *std::max_element(own_times.begin(), own_times.end());
  std::string per_count;
  for (const auto& [needed, figures] : by_needed) {
    char text[48];
    std::snprintf(text, sizeof text, "%s%zu reads %lld (%zu)", per_count.empty() ? "" : ", ", needed,
                  static_cast<long long>(figures.second), figures.first);
    per_count += text;
  }
  b.checks.note("%lld cycles of the block's own at worst over %zu lookups, limit 24", static_cast<long long>(worst),
                own_times.size());
  b.checks.note("worst by needed reads, with the number of lookups: %s", per_count.c_str());
  uint64_t lookups = 0;
  uint64_t reads = 0;
  for (unsigned t = 0; t < sparse; t++) {
    lookups += mix.counts[t].lookups;
    reads += mix.counts[t].reads;
  }
  b.checks.note("%u tenants backlogged: %llu lookups in the window, %.3f reads a lookup", sparse,
                static_cast<unsigned long long>(lookups), lookups ? static_cast<double>(reads) / lookups : 0.0);
  mix.finish();
}

// APB outputs at a reset of the block alone

namespace {

// APB requester that is not reset with the block. It holds its access until
// PREADY, also while rst_ni is low.
class HeldApb : public Agent {
 public:
  explicit HeldApb(Env& env) : env_(env) {}

  void start(bool write, uint16_t address, uint32_t data) {
    write_ = write;
    address_ = address;
    data_ = data;
    phase_ = Phase::Setup;
    done = false;
  }
  void drive(Pins& pins) override {
    pins.psel = phase_ != Phase::Idle;
    pins.penable = phase_ == Phase::Access;
    pins.pwrite = write_;
    pins.paddr = address_;
    pins.pwdata = data_;
    pins.pstrb = write_ ? 0xF : 0;
    pins.pprot = 0;
  }
  void sample(const Pins& pins) override {
    ready_now = false;
    if (phase_ == Phase::Setup) {
      phase_ = Phase::Access;
      return;
    }
    if (phase_ != Phase::Access || !pins.pready) return;
    ready_now = true;
    done = true;
    done_edge = env_.edges_since_reset();
    slverr = pins.pslverr;
    rdata = pins.prdata;
    phase_ = Phase::Idle;
    env_.progress();
  }

  bool ready_now = false;
  bool done = false;
  uint64_t done_edge = 0;
  bool slverr = false;
  uint32_t rdata = 0;

 private:
  enum class Phase { Idle, Setup, Access };
  Env& env_;
  Phase phase_ = Phase::Idle;
  bool write_ = false;
  uint16_t address_ = 0;
  uint32_t data_ = 0;
};

struct ApbOutputs {
  bool ready = false;
  bool error = false;
  uint32_t data = 0;
};

bool access(Bench& b, HeldApb& apb, bool write, uint16_t address, uint32_t data) {
  apb.start(write, address, data);
  return b.env.wait_until([&apb] { return apb.done; }, 64, "APB access");
}

}  // namespace

// rst_ni falls between the edges in the cycle in which an access shows
// PREADY. The outputs must hold until the rising edge and be low and zero
// from it through the reset. After the reset the requester either holds an
// access across the end of the reset or starts one in the first open cycle.
void test_apb_reset_edge(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const swl::BuildParams& p = b.params;
  const uint32_t id = p.tenants | (p.banks << 8) | ((p.tenants == 4 ? 1u : 0u) << 16) | (0x10u << 24);
  const uint32_t row = static_cast<uint32_t>(rng()) | 1u;
  const uint32_t mask = 0x2A;

  struct Case {
    const char* what;
    bool write;
    uint16_t address;
    uint32_t data;
    bool error;
    bool held;  // the access after the reset starts while rst_ni is low
  };
  const Case cases[] = {
      {"read of MATRIX_LO[5]", false, swl::reg::matrix_lo(5), row, false, true},
      {"write to ID, refused", true, swl::reg::kId, 0x12345678u, true, false},
      {"write to IRQ_MASK", true, swl::reg::kIrqMask, 0x15, false, true},
  };

  b.reset();
  HeldApb apb(b.env);
  b.env.remove(&b.apb);
  b.env.add(&apb);

  for (const Case& c : cases) {
    b.env.run(4);
    if (!c.write) {
      access(b, apb, true, c.address, c.data);
      b.checks.check(!apb.slverr, "%s: PSLVERR on the write before it", c.what);
    }

    // rst_ni falls after the falling edge of the PREADY cycle
    ApbOutputs before;
    ApbOutputs after;
    bool fell = false;
    b.env.before_edge = [&] {
      if (fell || !apb.ready_now) return;
      Pins& pins = b.env.pins();
      before = {pins.pready, pins.pslverr, pins.prdata};
      b.env.set_reset(true);
      b.env.dut().settle(pins);
      after = {pins.pready, pins.pslverr, pins.prdata};
      fell = true;
    };
    apb.start(c.write, c.address, c.data);
    b.env.wait_until([&fell] { return fell; }, 64, "the PREADY cycle");
    b.env.before_edge = nullptr;
    if (!fell) break;

    uint32_t data = c.write ? before.data : c.data;
    b.checks.check(before.ready && before.error == c.error && before.data == data,
                   "%s: PREADY %d PSLVERR %d PRDATA 0x%08x before rst_ni fell, expected 1 %d 0x%08x", c.what,
                   before.ready, before.error, before.data, c.error, data);
    b.checks.check(after.ready == before.ready && after.error == before.error && after.data == before.data,
                   "%s: rst_ni fell between the edges and PREADY %d PSLVERR %d PRDATA 0x%08x changed at once "
                   "to %d %d 0x%08x, expected them held until the rising edge", c.what, before.ready, before.error,
                   before.data, after.ready, after.error, after.data);

    // Low and zero from the first rising edge in reset
    for (unsigned cycle = 0; cycle < 6; cycle++) {
      if (cycle == 2 && c.held) {
        if (c.write) {
          apb.start(true, swl::reg::kIrqMask, mask);
        } else {
          apb.start(false, swl::reg::kId, 0);
        }
      }
      b.env.step();
      const Pins& pins = b.env.pins();
      b.checks.check(!pins.pready && !pins.pslverr && pins.prdata == 0,
                     "%s: cycle %u after rst_ni fell: PREADY %d PSLVERR %d PRDATA 0x%08x, expected 0 0 0", c.what,
                     cycle + 1, pins.pready, pins.pslverr, pins.prdata);
    }
    b.env.set_reset(false);

    if (c.held) {
      // Taken up as if the first cycle after the reset were its setup cycle
      b.env.wait_until([&apb] { return apb.done; }, 32, "the access held across the reset");
      b.checks.note("%s: access held across the end of the reset done at edge %llu after rst_ni rose", c.what,
                    static_cast<unsigned long long>(apb.done_edge));
      b.checks.check(apb.done_edge == 4 || apb.done_edge == 5,
                     "%s: access held across the end of the reset done at edge %llu after rst_ni rose, expected 4 "
                     "or 5", c.what, static_cast<unsigned long long>(apb.done_edge));
      if (c.write) {
        b.checks.check(!apb.slverr, "%s: PSLVERR on the IRQ_MASK write held across the reset", c.what);
        access(b, apb, false, swl::reg::kIrqMask, 0);
        b.checks.check(apb.rdata == mask, "%s: IRQ_MASK reads 0x%08x after a write held across the reset, "
                       "expected 0x%08x", c.what, apb.rdata, mask);
      } else {
        b.checks.check(!apb.slverr && apb.rdata == id, "%s: ID read held across the reset: PSLVERR %d PRDATA "
                       "0x%08x, expected 0 0x%08x", c.what, apb.slverr, apb.rdata, id);
      }
    } else {
      // Setup in the first open cycle, PREADY in the second access cycle
      while (b.env.edges_since_reset() < 3) b.env.step();
      access(b, apb, false, swl::reg::matrix_lo(5), 0);
      b.checks.check(apb.done_edge == 5 && !apb.slverr && apb.rdata == 0,
                     "%s: read of MATRIX_LO[5] set up in the first open cycle: done at edge %llu with PSLVERR %d "
                     "PRDATA 0x%08x, expected edge 5, 0 and the reset value 0", c.what,
                     static_cast<unsigned long long>(apb.done_edge), apb.slverr, apb.rdata);
    }
  }

  b.env.remove(&apb);
  b.env.add(&b.apb);
}
