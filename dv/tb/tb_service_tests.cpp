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

// Lookups measured and over the limit, and the worst wait with its request
// handshake and the results of other tenants meanwhile
struct WaitTally {
  uint64_t measured = 0;
  uint64_t late = 0;
  uint64_t worst = 0;
  uint64_t worst_at = 0;
  uint64_t worst_others = 0;

  void add(uint64_t took, uint64_t limit, uint64_t accepted, uint64_t others) {
    measured++;
    if (took > limit) late++;
    if (took > worst) {
      worst = took;
      worst_at = accepted;
      worst_others = others;
    }
  }
};

}  // namespace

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
