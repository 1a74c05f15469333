#include "tb_service_tests.h"

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

using swl::LookupRequest;

namespace {

// Every tenant enabled with an equal part of the contexts and a valid
// default route, and every filter word zero, so each lookup is decided
// DEFAULT at admission without a read
void start_without_candidates(Bench& b, std::mt19937_64& rng) {
  swl::RandomConfigOptions options;
  options.table_log2 = 6;
  swl::Config config = swl::random_config(b.build, rng(), options);
  for (swl::TenantConfig& tenant : config.tenant) {
    tenant.guarantee = b.params.contexts / b.tenants();
    tenant.shared_max = 0;
    for (swl::BankConfig& bank : tenant.bank) {
      for (swl::FamilyConfig& family : bank.family) family.default_valid = true;
    }
  }
  b.reset();
  b.use_config(config);
  b.program(true);
  for (unsigned t = 0; t < b.tenants(); t++) b.credits.grant(t, 4000);
  b.env.wait_until([&b] { return b.credits.idle(); }, 10000, "credit transfers");
}

LookupRequest any_request(Bench& b, std::mt19937_64& rng, unsigned tenant) {
  unsigned family = static_cast<unsigned>(rng() % 2);
  return b.request(tenant, family, swl::random_key(family, rng));
}

void write_enable(Bench& b, unsigned tenant, bool enable) {
  swl::TenantConfig& tc = b.config.tenant[tenant];
  tc.enable = enable;
  b.write(swl::reg::tenant(tenant, swl::reg::kTenantCtrl), (enable ? 1u : 0u) | (tc.active_bank << 1), false,
          "TENANT_CTRL");
}

// Keeps every tenant's credit counter above 2,000
void top_up_credits(Bench& b) {
  if (!b.credits.idle()) return;
  for (unsigned t = 0; t < b.tenants(); t++) {
    if (b.credits.counter(t) < 2000) b.credits.grant(t, 4000);
  }
}

}  // namespace

void set_memory(Bench& b, unsigned low, unsigned high) {
  b.memory.options.latency_min = low;
  b.memory.options.latency_max = high;
  b.memory.options.arready_rate = 1.0;
  b.memory.options.rvalid_gap = 0.0;
  b.memory.options.reorder = low != high;
  b.memory.options.interleave = true;
}

swl::Config one_read_config(Bench& b, std::mt19937_64& rng) {
  swl::RandomConfigOptions options;
  options.v4_slots = 1;
  options.v6_slots = 0;
  options.table_log2 = 4;
  options.budget = 1;
  swl::Config config = swl::random_config(b.build, rng(), options);
  config.enable = true;
  for (swl::TenantConfig& tenant : config.tenant) {
    tenant.enable = true;
    tenant.guarantee = 32;
    tenant.shared_max = 0;
    uint32_t nexthop = 1 + static_cast<uint32_t>(rng() % 0xFFFFFE);
    for (swl::BankConfig& bank : tenant.bank) {
      for (swl::FamilyConfig& family : bank.family) {
        family.lengths.fill(swl::kLenUnused);
        family.region_log2 = 0;
      }
      bank.family[swl::kFamilyV4].lengths[0] = 24;
      bank.family[swl::kFamilyV4].default_valid = true;
      bank.family[swl::kFamilyV4].default_nexthop = nexthop;
    }
  }
  return config;
}

void fill_one_read_words(Bench& b, unsigned first_busy) {
  for (unsigned t = first_busy; t < b.tenants(); t++) {
    const swl::TenantConfig& tc = b.config.tenant[t];
    b.tables->filters().set_word(0, tc.bank[tc.active_bank].family[swl::kFamilyV4].region_base, ~uint64_t{0});
  }
}

// A tenant with one lookup at a time among tenants that keep their ingress
// queues full, then one enabled tenant among disabled ones, all backlogged
void test_decision_wait(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  const unsigned limit = 24;
  start_without_candidates(b, rng);
  b.lookups.respect_space = true;

  // Sources and hooks of both phases
  std::vector<bool> backlogged(tenants, false);
  std::vector<unsigned> queued(tenants, 0);
  std::function<void()> on_tick;
  std::function<void(unsigned tenant, uint64_t cycle)> on_accept;
  std::function<void(unsigned tenant, uint64_t cycle)> on_result;
  auto predict = b.lookups.on_accept;
  auto check_result = b.results.on_result;
  b.lookups.on_accept = [&](const LookupRequest& request, uint64_t cycle) {
    predict(request, cycle);
    if (queued[request.tenant] > 0) queued[request.tenant]--;
    if (on_accept) on_accept(request.tenant, cycle);
  };
  b.results.on_result = [&](uint64_t word, uint64_t cycle) {
    check_result(word, cycle);
    if (on_result) on_result(swl::Result::unpack(word).tenant, cycle);
  };
  b.env.tick = [&] {
    for (unsigned t = 0; t < tenants; t++) {
      while (backlogged[t] && queued[t] < 2) {
        b.send(any_request(b, rng, t));
        queued[t]++;
      }
    }
    if (b.credits.idle()) {
      for (unsigned t = 0; t < tenants; t++) {
        if (b.credits.counter(t) < 2000) b.credits.grant(t, 4000);
      }
    }
    if (on_tick) on_tick();
  };

  // Phase 1: tenant 0 alone, 50 to 350 cycles after its last result
  const unsigned sparse = 0;
  bool sending = false;
  bool waiting = false;
  uint64_t next_send = b.env.cycle() + 500;
  uint64_t accepted_at = 0;
  uint64_t others = 0;
  WaitTally waits;
  on_tick = [&] {
    if (!sending || waiting || b.env.cycle() < next_send) return;
    b.send(any_request(b, rng, sparse));
    queued[sparse]++;
    waiting = true;
  };
  on_accept = [&](unsigned tenant, uint64_t cycle) {
    if (tenant != sparse) return;
    accepted_at = cycle;
    others = 0;
  };
  on_result = [&](unsigned tenant, uint64_t cycle) {
    if (tenant != sparse) {
      others++;
      return;
    }
    uint64_t took = b.results.first_valid_cycle - accepted_at;
    waits.add(took, limit, accepted_at, others);
    b.checks.check(took <= limit,
                   "tenant %u lookup accepted at cycle %llu: result TVALID %llu cycles later, after %llu "
                   "results of other tenants, limit %u",
                   sparse, static_cast<unsigned long long>(accepted_at), static_cast<unsigned long long>(took),
                   static_cast<unsigned long long>(others), limit);
    waiting = false;
    next_send = cycle + b.env.range(50, 350);
  };
  // A late result shows less often among three tenants than among fifteen,
  // so the small build runs four configurations of 40,000 cycles each
  uint64_t phase_cycles = 0;
  uint64_t phase_results = 0;
  for (unsigned segment = 0; segment < 16 / tenants; segment++) {
    if (segment > 0) {
      start_without_candidates(b, rng);
      std::fill(queued.begin(), queued.end(), 0);
    }
    for (unsigned t = 0; t < tenants; t++) backlogged[t] = t != sparse;
    sending = true;
    waiting = false;
    next_send = b.env.cycle() + 500;
    const uint64_t segment_start = b.env.cycle();
    const uint64_t received = b.results.received;
    b.env.run(40000);
    for (unsigned t = 0; t < tenants; t++) backlogged[t] = false;
    sending = false;
    b.drain();
    phase_cycles += b.env.cycle() - segment_start;
    phase_results += b.results.received - received;
  }
  on_tick = nullptr;
  b.checks.check(waits.measured >= 80, "only %llu lookups of tenant %u measured",
                 static_cast<unsigned long long>(waits.measured), sparse);
  b.checks.note("tenant %u among %u backlogged tenants: %llu lookups, %llu over %u cycles, worst %llu cycles "
                "(accepted at cycle %llu, %llu results of others meanwhile), %llu results in %llu cycles",
                sparse, tenants - 1, static_cast<unsigned long long>(waits.measured),
                static_cast<unsigned long long>(waits.late), limit, static_cast<unsigned long long>(waits.worst),
                static_cast<unsigned long long>(waits.worst_at), static_cast<unsigned long long>(waits.worst_others),
                static_cast<unsigned long long>(phase_results),
                static_cast<unsigned long long>(phase_cycles));

  // Phase 2: every tenant backlogged and all but one disabled. The lookup
  // port, not the result port, limits the rate, so the enabled tenant's
  // results keep pace with its requests. Each of its lookups must then
  // finish within 24 cycles of its request handshake, or of the previous
  // result of its tenant when that came later, since from there on it is
  // the tenant's oldest lookup.
  const unsigned kept = static_cast<unsigned>(b.env.range(0, tenants - 1));
  for (unsigned t = 0; t < tenants; t++) {
    if (t != kept) write_enable(b, t, false);
  }
  for (unsigned t = 0; t < tenants; t++) backlogged[t] = true;
  const uint64_t warm_up = b.env.cycle() + 1000;
  std::deque<std::pair<uint64_t, uint64_t>> open;  // request handshake, results of others by then
  uint64_t others_total = 0;
  uint64_t previous = 0;
  WaitTally kept_waits;
  on_accept = [&](unsigned tenant, uint64_t cycle) {
    if (tenant == kept) open.emplace_back(cycle, others_total);
  };
  on_result = [&](unsigned tenant, uint64_t) {
    if (tenant != kept) {
      others_total++;
      return;
    }
    if (open.empty()) return;
    auto [accepted, before] = open.front();
    open.pop_front();
    uint64_t from = std::max(accepted, previous);
    previous = b.results.first_valid_cycle;
    if (accepted < warm_up) return;
    uint64_t took = b.results.first_valid_cycle - from;
    uint64_t between = others_total - before;
    kept_waits.add(took, limit, accepted, between);
    b.checks.check(took <= limit,
                   "tenant %u, enabled among disabled tenants, lookup accepted at cycle %llu and oldest from "
                   "cycle %llu: result TVALID %llu cycles later, %llu results of disabled tenants since its request, "
                   "limit %u",
                   kept, static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(from),
                   static_cast<unsigned long long>(took), static_cast<unsigned long long>(between), limit);
  };
  const uint64_t second_start = b.env.cycle();
  const uint64_t received_before = b.results.received;
  b.env.run(11000);
  for (unsigned t = 0; t < tenants; t++) backlogged[t] = false;
  b.drain();
  b.checks.check(kept_waits.measured >= 100, "only %llu results of tenant %u measured among disabled tenants",
                 static_cast<unsigned long long>(kept_waits.measured), kept);
  b.checks.check(b.memory.ar_count == 0, "%llu reads for lookups without a candidate",
                 static_cast<unsigned long long>(b.memory.ar_count));
  b.checks.note("tenant %u enabled among %u disabled tenants, all backlogged: %llu lookups, %llu over %u cycles, "
                "worst %llu cycles (accepted at cycle %llu, %llu results of others meanwhile), %llu results in "
                "%llu cycles",
                kept, tenants - 1, static_cast<unsigned long long>(kept_waits.measured),
                static_cast<unsigned long long>(kept_waits.late), limit,
                static_cast<unsigned long long>(kept_waits.worst), static_cast<unsigned long long>(kept_waits.worst_at),
                static_cast<unsigned long long>(kept_waits.worst_others),
                static_cast<unsigned long long>(b.results.received - received_before),
                static_cast<unsigned long long>(b.env.cycle() - second_start));

  // Phase 3: the same with TREADY high one cycle in two, so the result port
  // limits the rate and the enabled tenant fills its guarantee of contexts.
  // With eight of its lookups unanswered the next one holds a context and
  // is decided, so it is ready as soon as the previous result is chosen and
  // must follow it after at most 2T - 1 results of other tenants.
  const unsigned bound = 2 * tenants - 1;
  bool armed = false;
  uint64_t last_at = 0;
  uint64_t between = 0;
  uint64_t gaps = 0;
  uint64_t most_between = 0;
  uint64_t most_at = 0;
  uint64_t settled = 0;
  on_accept = nullptr;
  on_result = [&](unsigned tenant, uint64_t cycle) {
    if (tenant != kept) {
      between++;
      return;
    }
    if (armed) {
      gaps++;
      if (between > most_between) {
        most_between = between;
        most_at = last_at;
      }
      b.checks.check(between <= bound,
                     "tenant %u, enabled among disabled tenants with its contexts full: %llu results of others "
                     "between its results taken in cycles %llu and %llu, bound %u",
                     kept, static_cast<unsigned long long>(between), static_cast<unsigned long long>(last_at),
                     static_cast<unsigned long long>(cycle), bound);
    }
    between = 0;
    last_at = cycle;
    armed = cycle >= settled && b.scoreboard->pending(kept) >= 8;
  };
  b.results.ready_rate = 0.5;
  for (unsigned t = 0; t < tenants; t++) backlogged[t] = true;
  const uint64_t third_start = b.env.cycle();
  settled = third_start + 1000;
  b.env.run(11000);
  for (unsigned t = 0; t < tenants; t++) backlogged[t] = false;
  b.results.ready_rate = 1.0;
  b.drain();
  b.checks.check(gaps >= 100, "only %llu results of tenant %u measured with its contexts full",
                 static_cast<unsigned long long>(gaps), kept);
  b.checks.note("tenant %u with its contexts full among disabled tenants: %llu results measured, at most %llu of "
                "others between two (after cycle %llu), bound %u, %llu cycles",
                kept, static_cast<unsigned long long>(gaps), static_cast<unsigned long long>(most_between),
                static_cast<unsigned long long>(most_at), bound,
                static_cast<unsigned long long>(b.env.cycle() - third_start));

  b.env.tick = nullptr;
  b.lookups.on_accept = predict;
  b.results.on_result = check_result;
  b.lookups.respect_space = false;
  b.check_read_totals();
}

namespace {

// Cycles of a sorted list that lie in [from, to): how many, the longest run
// of consecutive cycles, the cycle that run ends in, and the runs of at
// least `long_run` cycles with the cycles in which the first and the last of
// them reach that length
struct Runs {
  uint64_t count = 0;
  uint64_t longest = 0;
  uint64_t longest_end = 0;
  uint64_t long_runs = 0;
  uint64_t first_long = 0;
  uint64_t last_long = 0;
};

Runs runs_in(const std::vector<uint64_t>& cycles, uint64_t from, uint64_t to, uint64_t long_run = 0) {
  Runs runs;
  uint64_t length = 0;
  uint64_t previous = 0;
  for (auto it = std::lower_bound(cycles.begin(), cycles.end(), from); it != cycles.end() && *it < to; ++it) {
    runs.count++;
    length = length && *it == previous + 1 ? length + 1 : 1;
    previous = *it;
    if (long_run && length == long_run) {
      if (!runs.long_runs++) runs.first_long = *it;
      runs.last_long = *it;
    }
    if (length > runs.longest) {
      runs.longest = length;
      runs.longest_end = *it;
    }
  }
  return runs;
}

}  // namespace

// The last tenant, under its share, sends one lookup at a time that needs no
// read: DEFAULT with every filter word of its own zero, then ERROR with the
// tenant disabled. Every other tenant is backlogged with lookups that each
// need exactly one read, whose bucket decides them (one beat a read in the
// large build). The memory answers after a short latency, 8 cycles and then
// 8 to 64 in any order, with ARREADY high and a due beat returned in every
// cycle, and TREADY and the credits are high, so read outcomes decide
// lookups as often as the grant pacing lets them. Each lookup of the last
// tenant must have its result valid within 24 cycles of its request
// handshake. The test also counts the read outcomes (R beats with RLAST)
// that came while it waited and their longest run in consecutive cycles.
void test_decision_run(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  const unsigned sparse = tenants - 1;
  const uint64_t limit = 24;
  const unsigned beats = b.params.beats_per_bucket;

  // Four slots a family of lengths /16 to /32 and /40 to /128, so that a key
  // under a route is rarely a candidate at a second length, BUDGET = B_MAX,
  // a guarantee of C / T each and nothing shared, and a default route in
  // both families of the last tenant
  swl::RandomConfigOptions options;
  options.v4_slots = 4;
  options.v6_slots = 4;
  options.table_log2 = 10;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);
  for (unsigned t = 0; t < tenants; t++) {
    config.tenant[t].guarantee = b.params.contexts / tenants;
    config.tenant[t].shared_max = 0;
    for (unsigned f = 0; f < 2; f++) {
      std::vector<unsigned> lengths;
      for (unsigned length = f ? 40 : 16; length <= (f ? 128u : 32u); length++) lengths.push_back(length);
      std::shuffle(lengths.begin(), lengths.end(), rng);
      lengths.resize(4);
      std::sort(lengths.begin(), lengths.end(), std::greater<unsigned>());
      for (swl::BankConfig& bank : config.tenant[t].bank) {
        bank.family[f].lengths.fill(swl::kLenUnused);
        for (unsigned slot = 0; slot < 4; slot++) bank.family[f].lengths[slot] = static_cast<uint8_t>(lengths[slot]);
      }
    }
  }
  for (swl::BankConfig& bank : config.tenant[sparse].bank) {
    for (swl::FamilyConfig& family : bank.family) {
      family.default_valid = true;
      family.default_nexthop = 1 + static_cast<uint32_t>(rng() % 0xFFFFFE);
    }
  }
  b.reset();
  b.use_config(config);

  // Routes and single false positives of the other tenants, then the keys
  // among them that the model predicts to need exactly one primary read
  std::vector<std::vector<LookupRequest>> pool(tenants);
  std::vector<std::vector<std::pair<unsigned, swl::Key>>> drafts(tenants);
  for (unsigned t = 0; t < tenants; t++) {
    if (t == sparse) continue;
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = b.config.tenant[t].bank[b.config.tenant[t].active_bank].family[f];
      std::vector<unsigned> lengths;
      for (unsigned slot = 0; slot < b.params.banks; slot++) {
        if (fc.lengths[slot] != swl::kLenUnused) lengths.push_back(fc.lengths[slot]);
      }
      for (unsigned i = 0; i < 40; i++) {
        swl::Route route = swl::random_route(b.config, t, f, rng);
        if (b.tables->add(route) != swl::AddStatus::Added) continue;
        for (unsigned k = 0; k < 3; k++) drafts[t].emplace_back(f, swl::random_key_under(route, rng));
      }
      for (unsigned i = 0; i < 24 && !lengths.empty(); i++) {
        swl::Key key = swl::random_key(f, rng);
        b.tables->inject_false_positive(t, f, key, lengths[rng() % lengths.size()]);
        drafts[t].emplace_back(f, key);
      }
    }
  }
  for (unsigned t = 0; t < tenants; t++) {
    for (const auto& [family, key] : drafts[t]) {
      LookupRequest request = b.request(t, family, key);
      swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
      if (prediction.reads.size() == 1 && !prediction.reads[0].overflow) pool[t].push_back(request);
    }
    if (t != sparse) {
      b.checks.check(pool[t].size() >= 32, "tenant %u has only %zu keys of one read", t, pool[t].size());
    }
  }
  b.program(true);

  set_memory(b, 8, 8);
  b.lookups.respect_space = true;
  b.lookups.gap = 0.0;
  b.results.ready_rate = 1.0;
  b.results.hold_low = false;
  for (unsigned t = 0; t < tenants; t++) b.credits.grant(t, 4000);
  b.env.wait_until([&b] { return b.credits.idle(); }, 10000, "credit transfers");

  // Measurement state of the current phase
  struct Figures {
    uint64_t lookups = 0;         // of the other tenants, accepted in the window
    uint64_t not_one_read = 0;    // of those, lookups not predicted to need one read
    uint64_t results = 0;         // of the other tenants, taken in the window
    uint64_t ars = 0;
    uint64_t measured = 0;        // lookups of the last tenant
    uint64_t with_reads = 0;      // of those, lookups predicted to need a read
    uint64_t late = 0;
    uint64_t worst = 0;
    uint64_t worst_at = 0;
    Runs worst_runs;
    uint64_t total_wait = 0;
  };
  Figures fig;
  uint64_t window_start = 0;
  uint64_t window_end = 0;
  auto in_window = [&](uint64_t cycle) { return cycle >= window_start && cycle < window_end; };
  std::vector<uint64_t> outcome_cycles;  // cycles of every R beat with RLAST
  std::vector<unsigned> queued(tenants, 0);
  bool backlogged = false;
  bool sending = false;
  bool waiting = false;
  uint64_t next_send = 0;
  uint64_t accepted_at = 0;
  const char* phase_name = "";

  b.keep_records = true;
  auto predict = b.lookups.on_accept;
  auto check_result = b.results.on_result;
  auto saved_ar = b.memory.on_ar;
  auto saved_beat = b.memory.on_beat;
  b.lookups.on_accept = [&](const LookupRequest& request, uint64_t cycle) {
    predict(request, cycle);
    LookupRecord record = b.accepted.back();
    b.accepted.pop_back();
    const std::vector<swl::BucketRead>& reads = record.prediction.reads;
    if (request.tenant == sparse) {
      accepted_at = cycle;
      if (!reads.empty()) fig.with_reads++;
      return;
    }
    if (queued[request.tenant] > 0) queued[request.tenant]--;
    if (!in_window(cycle)) return;
    fig.lookups++;
    if (reads.size() != 1 || reads[0].overflow) fig.not_one_read++;
  };
  b.results.on_result = [&](uint64_t word, uint64_t cycle) {
    check_result(word, cycle);
    unsigned tenant = swl::Result::unpack(word).tenant;
    if (tenant != sparse) {
      if (in_window(cycle)) fig.results++;
      return;
    }
    uint64_t valid = b.results.first_valid_cycle;
    uint64_t took = valid - accepted_at;
    Runs runs = runs_in(outcome_cycles, accepted_at, valid);
    fig.measured++;
    fig.total_wait += took;
    if (took > limit) fig.late++;
    if (took > fig.worst) {
      fig.worst = took;
      fig.worst_at = accepted_at;
      fig.worst_runs = runs;
    }
    b.checks.check(took <= limit,
                   "%s: tenant %u lookup accepted at cycle %llu without a read: result TVALID %llu cycles later, "
                   "after %llu read outcomes (R beats with RLAST) with a longest run of %llu in a row ending in "
                   "cycle %llu, limit %llu",
                   phase_name, sparse, static_cast<unsigned long long>(accepted_at),
                   static_cast<unsigned long long>(took), static_cast<unsigned long long>(runs.count),
                   static_cast<unsigned long long>(runs.longest), static_cast<unsigned long long>(runs.longest_end),
                   static_cast<unsigned long long>(limit));
    waiting = false;
    next_send = cycle + b.env.range(50, 350);
  };
  b.memory.on_ar = [&](const ArRecord& record) {
    saved_ar(record);
    if (in_window(record.cycle)) fig.ars++;
  };
  b.memory.on_beat = [&](unsigned id, uint64_t address, bool last, uint64_t cycle) {
    if (saved_beat) saved_beat(id, address, last, cycle);
    if (last) outcome_cycles.push_back(cycle);
  };
  b.env.tick = [&] {
    for (unsigned t = 0; t < tenants; t++) {
      while (backlogged && t != sparse && queued[t] < 2) {
        LookupRequest request = pool[t][rng() % pool[t].size()];
        request.tag = b.next_tag++;
        b.send(request);
        queued[t]++;
      }
    }
    top_up_credits(b);
    if (sending && !waiting && b.env.cycle() >= next_send && b.env.cycle() < window_end) {
      // Ahead of the others' requests, so that its handshake does not wait
      // for a cycle in which no other tenant has ingress space
      unsigned family = static_cast<unsigned>(rng() % 2);
      b.lookups.push_front(b.request(sparse, family, swl::random_key(family, rng)));
      waiting = true;
    }
  };

  struct Phase {
    const char* name;
    bool disabled;
    unsigned latency_min;
    unsigned latency_max;
  };
  const Phase phases[] = {
      {"DEFAULT, latency 8", false, 8, 8},
      {"DEFAULT, latency 8 to 64", false, 8, 64},
      {"ERROR of a disabled tenant, latency 8", true, 8, 8},
      {"ERROR of a disabled tenant, latency 8 to 64", true, 8, 64},
  };
  const uint64_t window = 30000;
  const double bound = 1.0 / beats;  // one read a lookup
  uint64_t all_measured = 0;
  uint64_t all_late = 0;
  uint64_t all_worst = 0;
  const char* all_worst_phase = "";
  double lowest_rate = 1.0;
  double highest_rate = 0.0;
  backlogged = true;
  for (const Phase& phase : phases) {
    phase_name = phase.name;
    set_memory(b, phase.latency_min, phase.latency_max);
    if (phase.disabled && b.config.tenant[sparse].enable) write_enable(b, sparse, false);
    fig = Figures{};
    b.memory.clear_statistics();
    window_start = b.env.cycle() + 2000;
    window_end = window_start + window;
    next_send = window_start;
    sending = true;
    b.env.run(window_end - b.env.cycle());
    sending = false;
    b.env.wait_until([&waiting] { return !waiting; }, 20000, "the last lookup of the light tenant");

    const double cycles = static_cast<double>(window);
    const double rate = static_cast<double>(fig.results) / cycles;
    const Runs window_runs = runs_in(outcome_cycles, window_start, window_end, 16);
    lowest_rate = std::min(lowest_rate, rate);
    highest_rate = std::max(highest_rate, rate);
    all_measured += fig.measured;
    all_late += fig.late;
    if (fig.worst > all_worst) {
      all_worst = fig.worst;
      all_worst_phase = phase.name;
    }
    b.checks.check(fig.measured >= 60, "%s: only %llu lookups of tenant %u measured", phase.name,
                   static_cast<unsigned long long>(fig.measured), sparse);
    b.checks.check(fig.with_reads == 0, "%s: %llu lookups of tenant %u predicted to need a read", phase.name,
                   static_cast<unsigned long long>(fig.with_reads), sparse);
    b.checks.check(fig.lookups > 0 && fig.not_one_read == 0,
                   "%s: %llu of %llu lookups of the other tenants not predicted to need exactly one read",
                   phase.name, static_cast<unsigned long long>(fig.not_one_read),
                   static_cast<unsigned long long>(fig.lookups));
    b.checks.check(rate >= 0.9 * bound,
                   "%s: %u tenants backlogged at %.3f read-decided results per cycle, under 90%% of the memory "
                   "bound %.3f",
                   phase.name, tenants - 1, rate, bound);
    b.checks.check(b.memory.span_peak <= 256 + beats, "%s: %llu AR beats in the 256 cycles up to cycle %llu, limit %u",
                   phase.name, static_cast<unsigned long long>(b.memory.span_peak),
                   static_cast<unsigned long long>(b.memory.span_peak_end), 256 + beats);
    b.checks.note("%s: tenant %u %llu lookups, %llu over %llu cycles, worst %llu cycles (accepted at cycle %llu, "
                  "%llu read outcomes meanwhile, %llu of them in a row), mean %.1f cycles",
                  phase.name, sparse, static_cast<unsigned long long>(fig.measured),
                  static_cast<unsigned long long>(fig.late), static_cast<unsigned long long>(limit),
                  static_cast<unsigned long long>(fig.worst), static_cast<unsigned long long>(fig.worst_at),
                  static_cast<unsigned long long>(fig.worst_runs.count),
                  static_cast<unsigned long long>(fig.worst_runs.longest),
                  fig.measured ? static_cast<double>(fig.total_wait) / static_cast<double>(fig.measured) : 0.0);
    b.checks.note("%s: %u tenants backlogged at %.3f read-decided results per cycle (bound %.3f, grants paced at "
                  "15/16 of the beats: %.3f), %.3f ARs and %.3f read outcomes per cycle, longest run of read "
                  "outcomes in consecutive cycles %llu (ending in cycle %llu), %llu runs of 16 or more (cycles "
                  "%llu to %llu), at most %llu AR beats in 256 cycles, window of %llu cycles from cycle %llu",
                  phase.name, tenants - 1, rate, bound, bound * 15.0 / 16.0,
                  static_cast<double>(fig.ars) / cycles, static_cast<double>(window_runs.count) / cycles,
                  static_cast<unsigned long long>(window_runs.longest),
                  static_cast<unsigned long long>(window_runs.longest_end),
                  static_cast<unsigned long long>(window_runs.long_runs),
                  static_cast<unsigned long long>(window_runs.first_long),
                  static_cast<unsigned long long>(window_runs.last_long),
                  static_cast<unsigned long long>(b.memory.span_peak), static_cast<unsigned long long>(window),
                  static_cast<unsigned long long>(window_start));
  }
  b.checks.note("tenant %u without reads among %u backlogged tenants of one read a lookup: %llu lookups, %llu over "
                "%llu cycles, worst %llu cycles (%s); read-decided results per cycle %.3f to %.3f",
                sparse, tenants - 1, static_cast<unsigned long long>(all_measured),
                static_cast<unsigned long long>(all_late), static_cast<unsigned long long>(limit),
                static_cast<unsigned long long>(all_worst), all_worst_phase, lowest_rate, highest_rate);

  backlogged = false;
  b.env.tick = [&b] { top_up_credits(b); };
  b.drain();
  b.env.tick = nullptr;
  b.keep_records = false;
  b.lookups.on_accept = predict;
  b.results.on_result = check_result;
  b.memory.on_ar = saved_ar;
  b.memory.on_beat = saved_beat;
  b.lookups.respect_space = false;
  b.check_read_totals();
  b.check_err_status();
}

// Tenant 0 sends one IPv4 lookup at a time, 50 to 350 cycles after its
// previous result, while every other tenant keeps its ingress queue full.
// Each tenant has one IPv4 slot (/24), BUDGET 1, a table of 16 empty buckets
// and a filter region of one word. That word is all ones for the busy
// tenants, so each of their lookups makes one read, which misses and decides
// it DEFAULT, and zero for tenant 0, whose lookups are decided DEFAULT at
// arrival. The memory draws a latency of 200 to 400 cycles for every read.
// A lookup of tenant 0 has no memory latency, so its result must be valid
// within 24 cycles of the request handshake.
void test_decision_loaded(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  const unsigned light = 0;
  const uint64_t limit = 24;
  const uint64_t window = 40000;

  swl::Config config = one_read_config(b, rng);
  b.reset();
  b.use_config(config);
  fill_one_read_words(b, light + 1);
  b.program(true);

  set_memory(b, 200, 400);
  b.lookups.respect_space = true;
  b.lookups.gap = 0.0;
  b.results.ready_rate = 1.0;
  b.results.hold_low = false;
  for (unsigned t = 0; t < tenants; t++) b.credits.grant(t, 4000);
  b.env.wait_until([&b] { return b.credits.idle(); }, 10000, "credit transfers");

  // Measurement state
  uint64_t window_start = 0;
  uint64_t window_end = 0;
  auto in_window = [&](uint64_t cycle) { return cycle >= window_start && cycle < window_end; };
  std::vector<unsigned> queued(tenants, 0);
  std::vector<uint64_t> outcome_cycles;  // cycles of every R beat with RLAST
  uint64_t busy_lookups = 0;
  uint64_t busy_not_one_read = 0;
  uint64_t busy_results = 0;
  uint64_t light_with_reads = 0;
  uint64_t total_wait = 0;
  uint64_t worst_outcomes = 0;
  uint64_t worst_run = 0;
  WaitTally waits;
  bool backlogged = true;
  bool sending = false;
  bool waiting = false;
  uint64_t next_send = 0;
  uint64_t accepted_at = 0;

  b.keep_records = true;
  auto predict = b.lookups.on_accept;
  auto check_result = b.results.on_result;
  auto saved_beat = b.memory.on_beat;
  b.lookups.on_accept = [&](const LookupRequest& request, uint64_t cycle) {
    predict(request, cycle);
    LookupRecord record = b.accepted.back();
    b.accepted.pop_back();
    const std::vector<swl::BucketRead>& reads = record.prediction.reads;
    if (request.tenant == light) {
      accepted_at = cycle;
      if (!reads.empty()) light_with_reads++;
      return;
    }
    if (queued[request.tenant] > 0) queued[request.tenant]--;
    if (!in_window(cycle)) return;
    busy_lookups++;
    if (reads.size() != 1 || reads[0].overflow) busy_not_one_read++;
  };
  b.results.on_result = [&](uint64_t word, uint64_t cycle) {
    check_result(word, cycle);
    if (swl::Result::unpack(word).tenant != light) {
      if (in_window(cycle)) busy_results++;
      return;
    }
    uint64_t valid = b.results.first_valid_cycle;
    uint64_t took = valid - accepted_at;
    Runs runs = runs_in(outcome_cycles, accepted_at, valid);
    if (took > waits.worst) {
      worst_outcomes = runs.count;
      worst_run = runs.longest;
    }
    waits.add(took, limit, accepted_at, runs.count);
    total_wait += took;
    b.checks.check(took <= limit,
                   "tenant %u lookup accepted at cycle %llu without a read: result TVALID %llu cycles later, "
                   "after %llu read outcomes (R beats with RLAST) with a longest run of %llu in a row, limit %llu",
                   light, static_cast<unsigned long long>(accepted_at), static_cast<unsigned long long>(took),
                   static_cast<unsigned long long>(runs.count), static_cast<unsigned long long>(runs.longest),
                   static_cast<unsigned long long>(limit));
    waiting = false;
    next_send = cycle + b.env.range(50, 350);
  };
  b.memory.on_beat = [&](unsigned id, uint64_t address, bool last, uint64_t cycle) {
    if (saved_beat) saved_beat(id, address, last, cycle);
    if (last) outcome_cycles.push_back(cycle);
  };
  b.env.tick = [&] {
    for (unsigned t = 0; t < tenants; t++) {
      while (backlogged && t != light && queued[t] < 2) {
        unsigned family = swl::kFamilyV4;
        b.send(b.request(t, family, swl::random_key(family, rng)));
        queued[t]++;
      }
    }
    top_up_credits(b);
    if (sending && !waiting && b.env.cycle() >= next_send && b.env.cycle() < window_end) {
      // Ahead of the busy tenants' requests, as in decision_run
      unsigned family = swl::kFamilyV4;
      b.lookups.push_front(b.request(light, family, swl::random_key(family, rng)));
      waiting = true;
    }
  };

  // The memory pipeline fills over the first reads' latency
  window_start = b.env.cycle() + 2000;
  window_end = window_start + window;
  next_send = window_start;
  sending = true;
  b.env.run(window_end - b.env.cycle());
  sending = false;
  b.env.wait_until([&waiting] { return !waiting; }, 20000, "the last lookup of tenant 0");
  backlogged = false;

  const double rate = static_cast<double>(busy_results) / static_cast<double>(window);
  const Runs window_runs = runs_in(outcome_cycles, window_start, window_end);
  b.checks.check(waits.measured >= 80, "only %llu lookups of tenant %u measured",
                 static_cast<unsigned long long>(waits.measured), light);
  b.checks.check(light_with_reads == 0, "%llu lookups of tenant %u predicted to need a read",
                 static_cast<unsigned long long>(light_with_reads), light);
  b.checks.check(busy_lookups > 0 && busy_not_one_read == 0,
                 "%llu of %llu lookups of the busy tenants not predicted to need exactly one read",
                 static_cast<unsigned long long>(busy_not_one_read), static_cast<unsigned long long>(busy_lookups));
  b.checks.note("tenant %u without reads among %u backlogged tenants of one read a lookup, latency 200 to 400: "
                "%llu lookups, %llu over %llu cycles, worst %llu cycles (accepted at cycle %llu, %llu read outcomes "
                "meanwhile, %llu of them in a row), mean %.1f cycles",
                light, tenants - 1, static_cast<unsigned long long>(waits.measured),
                static_cast<unsigned long long>(waits.late), static_cast<unsigned long long>(limit),
                static_cast<unsigned long long>(waits.worst), static_cast<unsigned long long>(waits.worst_at),
                static_cast<unsigned long long>(worst_outcomes), static_cast<unsigned long long>(worst_run),
                waits.measured ? static_cast<double>(total_wait) / static_cast<double>(waits.measured) : 0.0);
  b.checks.note("busy tenants: %.3f results per cycle, %.3f read outcomes per cycle, longest run of read outcomes "
                "in consecutive cycles %llu, at most %zu reads outstanding, window of %llu cycles from cycle %llu",
                rate, static_cast<double>(window_runs.count) / static_cast<double>(window),
                static_cast<unsigned long long>(window_runs.longest), b.memory.peak_outstanding,
                static_cast<unsigned long long>(window), static_cast<unsigned long long>(window_start));

  b.env.tick = [&b] { top_up_credits(b); };
  b.drain();
  b.env.tick = nullptr;
  b.keep_records = false;
  b.lookups.on_accept = predict;
  b.results.on_result = check_result;
  b.memory.on_beat = saved_beat;
  b.lookups.respect_space = false;
  b.check_read_totals();
  b.check_err_status();
}

namespace {

// One pass: the unmarked tenants' lookups wait, each of them has its marks
// cleared by two results, and then every marked tenant's only lookup is
// decided before TREADY rises. The order of the results that follow is
// checked against Result credits.
void marks_round(Bench& b, std::mt19937_64& rng, const std::vector<unsigned>& unmarked,
                 const std::vector<unsigned>& marked, unsigned per_tenant, const char* name) {
  const unsigned tenants = b.tenants();
  const unsigned bound = 2 * tenants - 1;
  // Choices made while TREADY was low: one result presented, two waiting
  const size_t chosen_ahead = 3;

  std::vector<unsigned> sequence;
  std::vector<uint64_t> taken_at;
  bool recording = false;
  bool releasing = false;
  size_t released = 0;
  std::vector<unsigned> after_release(tenants, 0);
  auto check_result = b.results.on_result;
  b.results.on_result = [&](uint64_t word, uint64_t cycle) {
    check_result(word, cycle);
    unsigned tenant = swl::Result::unpack(word).tenant;
    if (recording) {
      sequence.push_back(tenant);
      taken_at.push_back(cycle);
    }
    if (!releasing) return;
    if (++released > chosen_ahead) after_release[tenant]++;
    bool cleared = std::all_of(unmarked.begin(), unmarked.end(),
                               [&](unsigned t) { return after_release[t] >= 2; });
    if (cleared) {
      b.results.hold_low = true;
      releasing = false;
    }
  };

  // Unmarked tenants' lookups wait behind TREADY
  b.results.hold_low = true;
  for (unsigned i = 0; i < per_tenant; i++) {
    for (unsigned t : unmarked) b.send(any_request(b, rng, t));
  }
  b.env.wait_until([&b] { return b.lookups.idle(); }, 20000, "lookups of the unmarked tenants");
  b.env.run(200);

  releasing = true;
  b.results.hold_low = false;
  b.env.wait_until([&] { return !releasing; }, 20000, "two results of every unmarked tenant");
  b.env.run(50);
  for (unsigned t : unmarked) {
    b.checks.check(b.scoreboard->pending(t) >= 6, "%s: tenant %u has only %zu results waiting", name, t,
                   b.scoreboard->pending(t));
  }

  // Marked tenants, idle until now, one lookup each
  std::vector<unsigned> order = marked;
  std::shuffle(order.begin(), order.end(), rng);
  for (unsigned t : order) b.send(any_request(b, rng, t));
  b.env.wait_until([&b] { return b.lookups.idle(); }, 20000, "lookups of the marked tenants");
  b.env.run(100);

  recording = true;
  b.results.hold_low = false;
  b.env.wait_until([&b] { return b.scoreboard->pending() == 0; }, 20000, "every result");
  recording = false;
  b.results.on_result = check_result;
  b.env.run(20);

  // Order of the results, M for the marked ones
  std::vector<bool> is_marked(tenants, false);
  for (unsigned t : marked) is_marked[t] = true;
  std::vector<long> last_of(tenants, -1);
  for (size_t i = 0; i < sequence.size(); i++) last_of[sequence[i]] = static_cast<long>(i);
  std::string text;
  for (size_t i = 0; i < sequence.size() && i < 48; i++) {
    char word[8];
    std::snprintf(word, sizeof word, "%s%c%u", text.empty() ? "" : " ", is_marked[sequence[i]] ? 'M' : 'u',
                  sequence[i]);
    text += word;
  }
  if (sequence.size() > 48) text += " ...";
  b.checks.note("%s: %zu marked and %zu unmarked tenants, results in order: %s", name, marked.size(),
                unmarked.size(), text.c_str());

  // Two marked tenants in a row while an unmarked one still has a result
  for (size_t i = 0; i + 1 < sequence.size(); i++) {
    if (!is_marked[sequence[i]] || !is_marked[sequence[i + 1]]) continue;
    std::string ready;
    for (unsigned t : unmarked) {
      if (last_of[t] > static_cast<long>(i + 1)) ready += (ready.empty() ? "" : " ") + std::to_string(t);
    }
    b.checks.check(ready.empty(),
                   "%s: marked tenants %u and %u chosen one after the other (results %zu and %zu after TREADY "
                   "rose, taken in cycles %llu and %llu) while unmarked tenants %s were ready",
                   name, sequence[i], sequence[i + 1], i, i + 1, static_cast<unsigned long long>(taken_at[i]),
                   static_cast<unsigned long long>(taken_at[i + 1]), ready.c_str());
  }

  // Bounds of Result credits, the marked one for E = every other marked tenant
  for (unsigned t : unmarked) {
    long previous = -1;
    for (size_t i = 0; i < sequence.size(); i++) {
      if (sequence[i] != t) continue;
      size_t between = static_cast<size_t>(static_cast<long>(i) - previous - 1);
      b.checks.check(between <= bound, "%s: unmarked tenant %u chosen after %zu results of others, bound %u", name,
                     t, between, bound);
      previous = static_cast<long>(i);
    }
  }
  const size_t marked_bound = 2 * (marked.size() - 1) + 1;
  for (size_t i = 0; i < sequence.size(); i++) {
    if (!is_marked[sequence[i]]) continue;
    size_t before = i > chosen_ahead ? i - chosen_ahead : 0;
    b.checks.check(before <= marked_bound,
                   "%s: marked tenant %u chosen after %zu results of others beyond the %zu chosen before, "
                   "bound %zu",
                   name, sequence[i], before, chosen_ahead, marked_bound);
  }
  for (unsigned t : marked) {
    b.checks.check(last_of[t] >= 0, "%s: no result of marked tenant %u", name, t);
  }
}

}  // namespace

// Marked tenants among unmarked ones that are ready: first tenants T/2 to
// T - 1 unmarked, then random splits
void test_result_marks(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  start_without_candidates(b, rng);

  std::vector<unsigned> marked;
  std::vector<unsigned> unmarked;
  for (unsigned t = 0; t < tenants; t++) (t < tenants / 2 ? marked : unmarked).push_back(t);
  marks_round(b, rng, unmarked, marked, 16, "halves");

  for (unsigned round = 1; round <= 3; round++) {
    std::vector<unsigned> all(tenants);
    for (unsigned t = 0; t < tenants; t++) all[t] = t;
    std::shuffle(all.begin(), all.end(), rng);
    size_t count = static_cast<size_t>(b.env.range(2, tenants - 1));
    marked.assign(all.begin(), all.begin() + static_cast<long>(count));
    unmarked.assign(all.begin() + static_cast<long>(count), all.end());
    unsigned per_tenant = static_cast<unsigned>(b.env.range(12, 16));
    std::string name = "split " + std::to_string(round);
    marks_round(b, rng, unmarked, marked, per_tenant, name.c_str());
  }

  b.drain();
  b.check_read_totals();
  b.checks.check(b.memory.ar_count == 0, "%llu reads for lookups without a candidate",
                 static_cast<unsigned long long>(b.memory.ar_count));
}
