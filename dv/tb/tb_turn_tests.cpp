#include "tb_turn_tests.h"

#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_service_tests.h"

using swl::LookupRequest;

namespace {

// Tenants first_busy and up keep their ingress queues full with IPv4
// lookups of one read each, which misses and decides them DEFAULT, on the
// tables of decision_loaded. The tenants below first_busy have their filter
// words zero unless shape and fill give them a configuration and routes of
// their own.
class OneReadLoad : public BacklogSource {
 public:
  OneReadLoad(Bench& bench, unsigned first_busy, const std::function<void(swl::Config&)>& shape = nullptr,
              const std::function<void()>& fill = nullptr);

  LookupRequest next_request(unsigned tenant) override;
  void check_busy();
  void note_busy();
  // Stops the busy tenants, waits for every result and checks the totals
  void finish();

  uint64_t busy_lookups = 0;
  uint64_t busy_not_one_read = 0;
  uint64_t busy_results = 0;

 private:
  void count_lookup(unsigned tenant, const LookupRecord& record) override;
  void count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) override;
  void count_read(const ArRecord&, int) override {}

  unsigned first_busy_;
};

OneReadLoad::OneReadLoad(Bench& bench, unsigned first_busy, const std::function<void(swl::Config&)>& shape,
                         const std::function<void()>& fill)
    : BacklogSource(bench, std::vector<uint32_t>(bench.tenants(), 1), -1), first_busy_(first_busy) {
  for (unsigned t = 0; t < first_busy; t++) backlogged[t] = false;
  swl::Config config = one_read_config(b, rng);
  if (shape) shape(config);
  b.reset();
  b.use_config(config);
  fill_one_read_words(b, first_busy);
  if (fill) fill();
  b.program(true);
  set_memory(b, 200, 400);
  start_sources();
}

LookupRequest OneReadLoad::next_request(unsigned tenant) {
  return b.request(tenant, swl::kFamilyV4, swl::random_key(swl::kFamilyV4, rng));
}

void OneReadLoad::count_lookup(unsigned tenant, const LookupRecord& record) {
  if (tenant < first_busy_) return;
  busy_lookups++;
  const std::vector<swl::BucketRead>& reads = record.prediction.reads;
  if (reads.size() != 1 || reads[0].overflow) busy_not_one_read++;
}

void OneReadLoad::count_result(unsigned tenant, std::optional<uint64_t>) {
  if (tenant >= first_busy_) busy_results++;
}

void OneReadLoad::check_busy() {
  b.checks.check(busy_lookups > 0 && busy_not_one_read == 0,
                 "%llu of %llu lookups of the busy tenants not predicted to need exactly one read",
                 static_cast<unsigned long long>(busy_not_one_read), static_cast<unsigned long long>(busy_lookups));
}

void OneReadLoad::note_busy() {
  const double cycles = static_cast<double>(window_end - window_start);
  std::string busy = "tenant " + std::to_string(first_busy_);
  if (first_busy_ + 1 < b.tenants()) {
    busy = "tenants " + std::to_string(first_busy_) + " to " + std::to_string(b.tenants() - 1);
  }
  b.checks.note("%s backlogged, one read a lookup, latency 200 to 400: %.3f results per cycle, at most %zu reads "
                "outstanding, window of %llu cycles from cycle %llu",
                busy.c_str(), static_cast<double>(busy_results) / cycles,
                b.memory.peak_outstanding, static_cast<unsigned long long>(window_end - window_start),
                static_cast<unsigned long long>(window_start));
}

void OneReadLoad::finish() {
  std::fill(backlogged.begin(), backlogged.end(), false);
  b.drain();
  b.check_read_totals();
  b.check_err_status();
}

}  // namespace

// Tenants 0 to 3 (0 to 2 in the small build, so that one tenant stays busy)
// each send one IPv4 lookup, in consecutive cycles and ahead of the busy
// tenants' requests, 50 to 350 cycles after the last result of the previous
// burst. Their filter words are zero, so each lookup is decided DEFAULT at
// arrival and has no memory latency, and its result must be valid within 24
// cycles of its request handshake.
void test_decision_burst(Bench& b) {
  const unsigned light = std::min(4u, b.tenants() - 1);
  const uint64_t limit = 24;
  const uint64_t window = 40000;
  OneReadLoad load(b, light);

  std::vector<uint64_t> accepted_at(light, 0);
  std::vector<uint64_t> late_of(light, 0);
  unsigned open = 0;
  unsigned taken = 0;
  bool sending = true;
  uint64_t next_send = 0;
  uint64_t bursts = 0;
  uint64_t with_reads = 0;
  uint64_t total_wait = 0;
  uint64_t widest = 0;
  unsigned worst_tenant = 0;
  WaitTally waits;

  load.on_tick = [&] {
    const uint64_t now = b.env.cycle();
    if (!sending || open > 0 || now < next_send || !load.in_window(now)) return;
    for (unsigned t = light; t-- > 0;) {
      b.lookups.push_front(b.request(t, swl::kFamilyV4, swl::random_key(swl::kFamilyV4, load.rng)));
    }
    open = light;
    taken = 0;
    bursts++;
  };
  load.on_accept = [&](const LookupRecord& record, uint64_t cycle) {
    const unsigned t = record.request.tenant;
    if (t >= light) return;
    accepted_at[t] = cycle;
    if (!record.prediction.reads.empty()) with_reads++;
    if (t == light - 1) widest = std::max(widest, cycle - accepted_at[0]);
  };
  load.on_result = [&](uint64_t word, uint64_t cycle) {
    const unsigned t = swl::Result::unpack(word).tenant;
    if (t >= light || open == 0) return;
    const uint64_t took = b.results.first_valid_cycle - accepted_at[t];
    if (took > waits.worst) worst_tenant = t;
    waits.add(took, limit, accepted_at[t], taken);
    total_wait += took;
    if (took > limit) late_of[t]++;
    b.checks.check(took <= limit,
                   "tenant %u lookup accepted at cycle %llu in a burst of %u without a read: result TVALID %llu "
                   "cycles later, %u results of the burst before it, limit %llu",
                   t, static_cast<unsigned long long>(accepted_at[t]), light, static_cast<unsigned long long>(took),
                   taken, static_cast<unsigned long long>(limit));
    taken++;
    if (--open == 0) next_send = cycle + b.env.range(50, 350);
  };

  // The memory pipeline fills over the first reads' latency
  load.run(2000, window);
  sending = false;
  b.env.wait_until([&open] { return open == 0; }, 20000, "the last burst");

  std::string by_tenant;
  for (unsigned t = 0; t < light; t++) by_tenant += (t ? ", " : "") + std::to_string(late_of[t]);
  b.checks.check(waits.measured >= 400, "only %llu lookups of tenants 0 to %u measured",
                 static_cast<unsigned long long>(waits.measured), light - 1);
  b.checks.check(with_reads == 0, "%llu lookups of tenants 0 to %u predicted to need a read",
                 static_cast<unsigned long long>(with_reads), light - 1);
  load.check_busy();
  b.checks.note("tenants 0 to %u without reads, one lookup each a burst: %llu lookups in %llu bursts, %llu over "
                "%llu cycles (%s by tenant), worst %llu cycles (tenant %u, accepted at cycle %llu, %llu results of "
                "its burst before it), mean %.1f cycles, bursts accepted over at most %llu cycles",
                light - 1, static_cast<unsigned long long>(waits.measured), static_cast<unsigned long long>(bursts),
                static_cast<unsigned long long>(waits.late), static_cast<unsigned long long>(limit),
                by_tenant.c_str(), static_cast<unsigned long long>(waits.worst), worst_tenant,
                static_cast<unsigned long long>(waits.worst_at), static_cast<unsigned long long>(waits.worst_others),
                waits.measured ? static_cast<double>(total_wait) / static_cast<double>(waits.measured) : 0.0,
                static_cast<unsigned long long>(widest + 1));
  load.note_busy();
  load.finish();
}

// Tenant 0 has two or three IPv4 slots, BUDGET = B_MAX, every bit of its
// filter words set and 30 to 40 routes at its longest slot length, none in
// an overflow bucket. Each of its keys lies under one of those routes, so a
// lookup reads every candidate's bucket in one round and the longest one's
// read decides it with a hit, while the shorter candidates' reads can still
// be at the memory. The next lookup follows 1 to 40 cycles after each
// result, often while its tenant still holds the previous context. The
// block's own time of each lookup, from the request handshake to the AR of
// the deciding read plus from that read's last R beat to result TVALID,
// must stay within 24 cycles. Cycles in which that read's beat is presented
// with RREADY low count as the block's, as in sparse_service.
void test_early_turn_held(Bench& b) {
  const unsigned light = 0;
  const uint64_t limit = 24;
  const uint64_t window = 40000;
  std::mt19937_64 rng(b.env.rng()());
  const unsigned slots = static_cast<unsigned>(2 + rng() % 2);

  struct Pick {
    LookupRequest request;
    std::multiset<uint64_t> needed;
  };
  std::vector<Pick> pool;
  unsigned route_count = 0;

  auto shape = [&](swl::Config& config) {
    std::vector<unsigned> lengths;
    for (unsigned length = 16; length <= 32; length++) lengths.push_back(length);
    std::shuffle(lengths.begin(), lengths.end(), rng);
    lengths.resize(slots);
    std::sort(lengths.begin(), lengths.end(), std::greater<unsigned>());
    swl::TenantConfig& tc = config.tenant[light];
    for (swl::BankConfig& bank : tc.bank) {
      swl::FamilyConfig& v4 = bank.family[swl::kFamilyV4];
      for (unsigned slot = 0; slot < slots; slot++) v4.lengths[slot] = static_cast<uint8_t>(lengths[slot]);
      v4.table_log2 = 8;
      bank.family[swl::kFamilyV6].table_base = tc.window_base + (uint64_t{1} << 14);
      bank.budget = b.params.budget_max;
    }
  };

  auto fill = [&] {
    const swl::TenantConfig& tc = b.config.tenant[light];
    const swl::FamilyConfig& v4 = tc.bank[tc.active_bank].family[swl::kFamilyV4];
    const unsigned longest = v4.lengths[0];
    const unsigned wanted = static_cast<unsigned>(30 + rng() % 11);
    std::map<uint64_t, unsigned> entries;
    std::vector<swl::Route> routes;
    for (unsigned attempt = 0; attempt < 1000 && routes.size() < wanted; attempt++) {
      swl::Route route;
      route.tenant = light;
      route.family = swl::kFamilyV4;
      route.length = longest;
      route.prefix = swl::random_key(swl::kFamilyV4, rng).masked(longest);
      route.nexthop = 1 + static_cast<uint32_t>(rng() % 0xFFFFFE);
      const uint64_t address = b.tables->primary_address(route);
      if (entries[address] >= swl::entries_per_bucket(swl::kFamilyV4)) continue;
      if (b.tables->add(route) != swl::AddStatus::Added) continue;
      entries[address]++;
      routes.push_back(route);
    }
    route_count = static_cast<unsigned>(routes.size());
    for (unsigned slot = 0; slot < slots; slot++) b.tables->filters().set_word(slot, v4.region_base, ~uint64_t{0});

    // Keys whose longest candidate hits, every candidate read in round 0
    for (const swl::Route& route : routes) {
      for (unsigned i = 0; i < 4; i++) {
        LookupRequest request = b.request(light, swl::kFamilyV4, swl::random_key_under(route, rng));
        swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
        bool one_round = std::all_of(prediction.reads.begin(), prediction.reads.end(),
                                     [](const swl::BucketRead& read) { return read.round == 0 && !read.overflow; });
        if (!one_round || prediction.reads.size() != slots || prediction.candidates.size() != slots ||
            prediction.candidates[0].outcome != swl::Outcome::Hit) {
          continue;
        }
        Pick pick;
        pick.request = request;
        for (const swl::Candidate& candidate : prediction.candidates) {
          if (!candidate.probed) break;
          pick.needed.insert(candidate.address);
          if (candidate.outcome != swl::Outcome::Miss) break;
        }
        pool.push_back(pick);
      }
    }
  };

  OneReadLoad load(b, light + 1, shape, fill);
  b.checks.check(route_count >= 30 && b.tables->overflow_buckets() == 0,
                 "tenant %u has %u routes and %llu overflow buckets", light, route_count,
                 static_cast<unsigned long long>(b.tables->overflow_buckets()));
  if (!b.checks.check(pool.size() >= 60, "only %zu keys of tenant %u decided by the first of %u reads", pool.size(),
                      light, slots)) {
    return;
  }

  struct Read {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t ar = 0;
    uint64_t last_beat = 0;
    std::vector<uint64_t> stalls;
  };
  struct Lookup {
    bool accepted = false;
    uint64_t accept = 0;
    bool behind_reads = false;
    std::multiset<uint64_t> needed;
    std::vector<Read> reads;
  };
  Lookup current;
  bool in_flight = false;
  bool sending = true;
  uint64_t next_send = 0;
  uint64_t outstanding = 0;
  uint64_t sent_behind_reads = 0;
  uint64_t worst_to_ar = 0;
  uint64_t worst_behind = 0;
  uint64_t worst_clear = 0;
  uint64_t total_own = 0;
  WaitTally own_times;

  load.on_tick = [&] {
    const uint64_t now = b.env.cycle();
    if (!sending || in_flight || now < next_send || !load.in_window(now)) return;
    const Pick& pick = pool[rng() % pool.size()];
    current = Lookup{};
    current.needed = pick.needed;
    LookupRequest request = pick.request;
    request.tag = b.next_tag++;
    b.lookups.push_front(request);
    in_flight = true;
  };
  load.on_accept = [&](const LookupRecord& record, uint64_t cycle) {
    if (record.request.tenant != light) return;
    current.accepted = true;
    current.accept = cycle;
    current.behind_reads = outstanding > 0;
  };
  load.on_ar = [&](const ArRecord& record, int tenant) {
    if (tenant != static_cast<int>(light)) return;
    outstanding++;
    if (!in_flight || !current.accepted) return;
    Read read;
    read.id = record.id;
    read.address = record.address;
    read.ar = record.cycle;
    current.reads.push_back(read);
  };
  auto source_beat = b.memory.on_beat;
  b.memory.on_beat = [&, source_beat](unsigned id, uint64_t address, bool last, uint64_t cycle) {
    source_beat(id, address, last, cycle);
    if (!last || b.tenant_of(address) != static_cast<int>(light)) return;
    outstanding--;
    for (Read& read : current.reads) {
      if (read.id == id && read.address == address && !read.last_beat) {
        read.last_beat = cycle;
        break;
      }
    }
  };
  b.memory.on_stall = [&](unsigned id, uint64_t address, uint64_t cycle) {
    for (Read& read : current.reads) {
      if (read.id == id && read.address == address && !read.last_beat) read.stalls.push_back(cycle);
    }
  };
  load.on_result = [&](uint64_t word, uint64_t cycle) {
    if (swl::Result::unpack(word).tenant != light) return;
    in_flight = false;
    next_send = cycle + b.env.range(1, 40);
    if (!load.in_window(current.accept)) return;

    // The needed read whose last beat came last decides the lookup
    std::multiset<uint64_t> unmatched = current.needed;
    std::vector<const Read*> needed_reads;
    const Read* deciding = nullptr;
    for (const Read& read : current.reads) {
      auto it = unmatched.find(read.address);
      if (it == unmatched.end() || !read.last_beat) continue;
      unmatched.erase(it);
      needed_reads.push_back(&read);
      if (!deciding || read.last_beat > deciding->last_beat) deciding = &read;
    }
    if (!b.checks.check(unmatched.empty() && deciding,
                        "tenant %u lookup accepted at cycle %llu: %zu of its needed reads not seen before its result",
                        light, static_cast<unsigned long long>(current.accept), unmatched.size())) {
      return;
    }

    const uint64_t valid = b.results.first_valid_cycle;
    const uint64_t to_ar = deciding->ar - current.accept;
    uint64_t stalled = 0;
    for (const Read* read : needed_reads) {
      stalled += static_cast<uint64_t>(std::count_if(read->stalls.begin(), read->stalls.end(),
                               [&](uint64_t at) { return at >= deciding->ar && at < deciding->last_beat; }));
    }
    const uint64_t own = to_ar + (valid - deciding->last_beat) + stalled;
    own_times.add(own, limit, current.accept, to_ar);
    total_own += own;
    worst_to_ar = std::max(worst_to_ar, to_ar);
    if (current.behind_reads) {
      sent_behind_reads++;
      worst_behind = std::max(worst_behind, own);
    } else {
      worst_clear = std::max(worst_clear, own);
    }
    b.checks.check(own <= limit,
                   "tenant %u lookup accepted at cycle %llu %s: deciding AR at %llu, its last R beat at %llu, "
                   "result TVALID at %llu, %llu cycles of a needed beat held by RREADY low: %llu cycles of the "
                   "block's own, limit %llu",
                   light, static_cast<unsigned long long>(current.accept),
                   current.behind_reads ? "with a read of an earlier lookup outstanding" : "with no read outstanding",
                   static_cast<unsigned long long>(deciding->ar), static_cast<unsigned long long>(deciding->last_beat),
                   static_cast<unsigned long long>(valid), static_cast<unsigned long long>(stalled),
                   static_cast<unsigned long long>(own), static_cast<unsigned long long>(limit));
  };

  load.run(2000, window);
  sending = false;
  b.env.wait_until([&in_flight] { return !in_flight; }, 20000, "the last lookup of tenant 0");

  b.checks.check(own_times.measured >= 60, "only %llu lookups of tenant %u measured",
                 static_cast<unsigned long long>(own_times.measured), light);
  load.check_busy();
  b.checks.note("tenant %u, %u slots, %u routes, decided by the first of its reads: %llu lookups, %llu over %llu "
                "cycles of the block's own, worst %llu (accepted at cycle %llu, deciding AR %llu cycles after the "
                "handshake), mean %.1f, deciding AR at most %llu cycles after the handshake",
                light, slots, route_count, static_cast<unsigned long long>(own_times.measured),
                static_cast<unsigned long long>(own_times.late), static_cast<unsigned long long>(limit),
                static_cast<unsigned long long>(own_times.worst), static_cast<unsigned long long>(own_times.worst_at),
                static_cast<unsigned long long>(own_times.worst_others),
                own_times.measured ? static_cast<double>(total_own) / static_cast<double>(own_times.measured) : 0.0,
                static_cast<unsigned long long>(worst_to_ar));
  b.checks.note("%llu lookups sent while a read of the previous lookup was outstanding, worst %llu cycles of the "
                "block's own among them and %llu among the others",
                static_cast<unsigned long long>(sent_behind_reads), static_cast<unsigned long long>(worst_behind),
                static_cast<unsigned long long>(worst_clear));
  load.note_busy();
  b.memory.on_stall = nullptr;
  load.finish();
}
