#include "tb_tests.h"
#include "tb_service_tests.h"
#include "tb_update_tests.h"
#include "tb_arbitration_tests.h"
#include "tb_turn_tests.h"
#include "tb_load_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <set>

using swl::Key;
using swl::LookupRequest;
using swl::Route;

namespace {

// Stimulus

struct RouteSet {
  std::map<std::pair<unsigned, unsigned>, std::vector<Route>> by_table;
  size_t size = 0;

  void add(const Route& route) {
    by_table[{route.tenant, route.family}].push_back(route);
    size++;
  }
  const std::vector<Route>* find(unsigned tenant, unsigned family) const {
    auto it = by_table.find({tenant, family});
    return it == by_table.end() || it->second.empty() ? nullptr : &it->second;
  }
};

bool placed(swl::AddStatus status) {
  return status == swl::AddStatus::Added || status == swl::AddStatus::AddedOverflow ||
         status == swl::AddStatus::Replaced;
}

RouteSet add_routes(Bench& b, unsigned per_family, std::mt19937_64& rng) {
  RouteSet routes;
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned f = 0; f < 2; f++) {
      for (unsigned i = 0; i < per_family; i++) {
        Route route = swl::random_route(b.config, t, f, rng);
        if (placed(b.tables->add(route))) routes.add(route);
      }
    }
  }
  return routes;
}

LookupRequest random_request(Bench& b, const RouteSet& routes, std::mt19937_64& rng,
                             double under_route, unsigned tenant_limit = 0) {
  unsigned tenants = tenant_limit ? tenant_limit : b.tenants();
  unsigned tenant = rng() % tenants;
  unsigned family = rng() % 2;
  const std::vector<Route>* list = routes.find(tenant, family);
  Key key;
  if (list && std::uniform_real_distribution<double>(0, 1)(rng) < under_route) {
    key = swl::random_key_under((*list)[rng() % list->size()], rng);
  } else {
    key = swl::random_key(family, rng);
  }
  return b.request(tenant, family, key);
}

// Some keys of every table become candidates at every length without a route
void add_false_positives(Bench& b, unsigned per_family, std::mt19937_64& rng,
                         std::vector<LookupRequest>* keys = nullptr) {
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned f = 0; f < 2; f++) {
      for (unsigned i = 0; i < per_family; i++) {
        Key key = swl::random_key(f, rng);
        b.tables->inject_all_false_positives(t, f, key);
        if (keys) keys->push_back(b.request(t, f, key));
      }
    }
  }
}

void stress_memory(Bench& b) {
  b.memory.options.latency_min = 8;
  b.memory.options.latency_max = 90;
  b.memory.options.arready_rate = 0.7;
  b.memory.options.rvalid_gap = 0.15;
  b.memory.options.reorder = true;
  b.memory.options.interleave = true;
}

void measure_memory(Bench& b) {
  b.memory.options.latency_min = 200;
  b.memory.options.latency_max = 400;
  b.memory.options.arready_rate = 1.0;
  b.memory.options.rvalid_gap = 0.0;
}

void zero_latency_memory(Bench& b) {
  b.memory.options.latency_min = 0;
  b.memory.options.latency_max = 0;
  b.memory.options.arready_rate = 1.0;
  b.memory.options.rvalid_gap = 0.0;
  b.memory.options.reorder = false;
}

// Credits follow the results that wait for them, with random delay
void credits_follow(Bench& b, double rate, unsigned most = 8) {
  b.env.tick = [&b, rate, most] {
    if (!b.credits.idle() || b.env.uniform() >= rate) return;
    std::vector<unsigned> short_of;
    for (unsigned t = 0; t < b.tenants(); t++) {
      if (b.scoreboard->pending(t) + 2 > b.credits.counter(t)) short_of.push_back(t);
    }
    if (short_of.empty()) return;
    unsigned tenant = short_of[b.env.range(0, short_of.size() - 1)];
    b.credits.push(tenant, static_cast<unsigned>(b.env.range(1, most)));
  };
}

void plenty_of_credits(Bench& b) {
  for (unsigned t = 0; t < b.tenants(); t++) b.credits.grant(t, 4000);
  b.env.wait_until([&b] { return b.credits.idle(); }, 10000, "credit transfers");
}

// Credits for every result still owed
void settle_credits(Bench& b) {
  for (unsigned t = 0; t < b.tenants(); t++) {
    size_t pending = b.scoreboard->pending(t);
    if (pending > b.credits.counter(t)) {
      b.credits.grant(t, static_cast<unsigned>(pending - b.credits.counter(t)));
    }
  }
}

// Requests drawn from a pool of keys, each with a fresh tag
std::vector<LookupRequest> draw_requests(Bench& b, const std::vector<LookupRequest>& keys,
                                         unsigned count, std::mt19937_64& rng) {
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < count; i++) {
    LookupRequest request = keys[rng() % keys.size()];
    request.tag = b.next_tag++;
    requests.push_back(request);
  }
  return requests;
}

bool send_all(Bench& b, const std::vector<LookupRequest>& requests, uint64_t limit = 2000000) {
  for (const LookupRequest& request : requests) b.send(request);
  return b.env.wait_until([&b] { return b.lookups.idle(); }, limit, "lookups accepted");
}

bool finish_traffic(Bench& b) {
  b.env.tick = nullptr;
  settle_credits(b);
  b.results.hold_low = false;
  b.memory.hold_arready = false;
  bool done = b.drain();
  if (done) b.check_read_totals();
  return done;
}

uint32_t id_value(const swl::BuildParams& p) {
  return p.tenants | (p.banks << 8) | ((p.tenants == 4 ? 1u : 0u) << 16) | (0x10u << 24);
}

uint32_t tenant_ctrl(const swl::TenantConfig& tc) {
  return (tc.enable ? 1u : 0u) | (tc.active_bank << 1);
}

void set_tenant_enable(Bench& b, unsigned tenant, bool enable) {
  b.config.tenant[tenant].enable = enable;
  b.write(swl::reg::tenant(tenant, swl::reg::kTenantCtrl), tenant_ctrl(b.config.tenant[tenant]),
          false, "TENANT_CTRL");
}

void set_engine_enable(Bench& b, bool enable) {
  b.config.enable = enable;
  b.write(swl::reg::kCtrl, enable ? 1 : 0, false, "CTRL");
}

// Standard start: reset, a random legal configuration and random tables
swl::RandomConfigOptions default_options() {
  swl::RandomConfigOptions options;
  options.v4_slots = 8;
  options.v6_slots = 8;
  options.table_log2 = 6;
  return options;
}

void start(Bench& b, const swl::Config& config) {
  b.reset();
  b.use_config(config);
}

// Random traffic with backpressure everywhere, checking results and read totals
void random_traffic(Bench& b, unsigned count, bool every_filter_word, bool statistics) {
  std::mt19937_64 rng(b.env.rng()());
  start(b, swl::random_config(b.build, rng(), default_options()));
  RouteSet routes = add_routes(b, 24, rng);
  add_false_positives(b, 3, rng);
  // A few buckets answer with an error response
  std::vector<uint64_t> addresses;
  for (const auto& [address, bucket] : b.tables->memory().buckets()) addresses.push_back(address);
  for (size_t i = 0; i < addresses.size(); i += 37) {
    b.tables->mark_error(addresses[i], 1u << (rng() % b.params.beats_per_bucket));
  }
  b.program(every_filter_word);

  // Short random latency with backpressure on every port, and arbitration
  // registers rewritten under traffic
  stress_memory(b);
  b.lookups.gap = 0.3;
  b.results.ready_rate = 0.7;
  credits_follow(b, 0.3);
  auto credit_tick = b.env.tick;
  b.env.tick = [&b, credit_tick] {
    credit_tick();
    if (!b.apb.idle() || b.env.uniform() >= 0.002) return;
    unsigned tenant = static_cast<unsigned>(b.env.range(0, b.tenants() - 1));
    ApbOp op;
    op.write = true;
    op.expect_error = false;
    if (b.env.uniform() < 0.5) {
      op.address = swl::reg::tenant(tenant, swl::reg::kWeight);
      op.data = static_cast<uint32_t>(b.env.range(0, 255));
      op.what = "WEIGHT under traffic";
    } else {
      op.address = swl::reg::tenant(tenant, swl::reg::kSharedMax);
      op.data = static_cast<uint32_t>(b.env.range(4, b.params.contexts));
      op.what = "SHARED_MAX under traffic";
    }
    b.apb.push(op);
  };
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < count; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  if (statistics) b.check_statistics();
  uint64_t stress_lookups = b.lookups.accepted;
  size_t stress_peak = b.memory.peak_outstanding;

  // Measurement latency with a dense stream, so that many lookups are in flight
  measure_memory(b);
  b.memory.options.arready_rate = 0.9;
  b.memory.options.rvalid_gap = 0.05;
  b.lookups.gap = 0.02;
  b.results.ready_rate = 0.9;
  credits_follow(b, 0.6, 32);
  b.memory.peak_outstanding = 0;
  requests.clear();
  for (unsigned i = 0; i < count / 2; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  if (statistics) b.check_statistics();
  b.checks.note("%zu routes, %llu lookups at short latency (peak %zu reads outstanding), %llu at "
                "200 to 400 cycles (peak %zu), %llu reads",
                routes.size, static_cast<unsigned long long>(stress_lookups), stress_peak,
                static_cast<unsigned long long>(b.lookups.accepted - stress_lookups),
                b.memory.peak_outstanding, static_cast<unsigned long long>(b.memory.ar_count));
}

// Tests

void test_random(Bench& b) { random_traffic(b, b.build == swl::Build::Large ? 8000 : 6000, false, true); }

void test_random_init(Bench& b) { random_traffic(b, 2000, true, false); }

void test_false_positive(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 10;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);
  // Half of the tables have a default route, the others answer MISS
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned f = 0; f < 2; f++) {
      for (swl::BankConfig& bank : config.tenant[t].bank) {
        bank.family[f].default_valid = (t + f) % 2 == 0;
        bank.family[f].default_nexthop = bank.family[f].default_valid ? 0x100000u + t * 2 + f : 0;
      }
    }
  }
  start(b, config);
  // Routes of 12 bits or more fill the buckets without covering the keys
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned f = 0; f < 2; f++) {
      for (unsigned i = 0; i < 24; i++) {
        Route route = swl::random_route(b.config, t, f, rng);
        if (route.length >= 12) b.tables->add(route);
      }
    }
  }
  std::vector<LookupRequest> keys;
  add_false_positives(b, 8, rng, &keys);
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);
  b.memory.options.latency_max = 30;

  // Keep the keys whose every candidate is false; short routes can cover
  // some of the others
  std::vector<LookupRequest> all_false;
  for (const LookupRequest& request : keys) {
    swl::Prediction prediction =
        swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    bool misses = std::all_of(prediction.candidates.begin(), prediction.candidates.end(),
                              [](const swl::Candidate& c) { return c.outcome == swl::Outcome::Miss; });
    if (misses && prediction.candidates.size() >= 2) all_false.push_back(request);
  }
  b.checks.check(all_false.size() >= keys.size() / 2, "only %zu of %zu keys have only false candidates",
                 all_false.size(), keys.size());
  keys = all_false;
  if (keys.empty()) return;

  unsigned serial = 0;
  unsigned defaults = 0;
  for (size_t i = 0; i < keys.size() && i < 60; i++) {
    auto record = b.serial(keys[i]);
    if (!record) break;
    serial++;
    swl::Status status = record->prediction.result.status;
    if (status == swl::Status::Default) defaults++;
    b.checks.check(status == swl::Status::Default || status == swl::Status::Miss,
                   "all-false lookup predicted %s", swl::to_string(record->prediction.result).c_str());
  }

  stress_memory(b);
  b.results.ready_rate = 0.8;
  std::vector<LookupRequest> requests = draw_requests(b, keys, 1500, rng);
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  b.check_statistics();
  b.checks.note("%u serial lookups with every candidate false, %u of them to a default route", serial,
                defaults);
}

void test_prefix_lengths(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 8;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);
  const std::vector<unsigned> v4 = {32, 31, 24, 1, 0};
  const std::vector<unsigned> v6 = {128, 127, 64, 32, 1, 0};
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (swl::BankConfig& bank : config.tenant[t].bank) {
      bank.family[0].lengths.fill(swl::kLenUnused);
      bank.family[1].lengths.fill(swl::kLenUnused);
      for (size_t s = 0; s < v4.size(); s++) bank.family[0].lengths[s] = v4[s];
      for (size_t s = 0; s < v6.size(); s++) bank.family[1].lengths[s] = v6[s];
      bank.family[0].default_valid = true;
      bank.family[0].default_nexthop = 0xD00000 + t;
      bank.family[1].default_valid = false;
    }
  }
  start(b, config);

  // Even tenants get a /0 route, odd ones /1 routes and the default
  RouteSet routes;
  swl::TrieSet tries(b.tenants());
  auto add = [&](unsigned t, unsigned f, const Key& prefix, unsigned length) {
    Route route;
    route.tenant = t;
    route.family = f;
    route.prefix = prefix.masked(length);
    route.length = length;
    route.nexthop = static_cast<uint32_t>(rng() & 0xFFFFFF);
    if (placed(b.tables->add(route))) {
      routes.add(route);
      tries.insert(route);
    }
  };
  std::vector<LookupRequest> requests;
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned f = 0; f < 2; f++) {
      if (t % 2 == 0) add(t, f, Key{}, 0);
      unsigned full = f == 0 ? 32 : 128;
      for (unsigned i = 0; i < 6; i++) {
        Key host = swl::random_key(f, rng);
        add(t, f, host, full);
        if (t % 2 == 1) add(t, f, host, 1);
        requests.push_back(b.request(t, f, host));
        Key neighbour = host;
        neighbour.set_bit(128 - full, !host.bit(128 - full));
        requests.push_back(b.request(t, f, neighbour));
        requests.push_back(b.request(t, f, swl::random_key(f, rng)));
      }
    }
  }
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);
  b.memory.options.latency_max = 20;

  std::map<unsigned, unsigned> hits;
  for (const LookupRequest& request : requests) {
    auto record = b.serial(request);
    if (!record) break;
    const swl::Result& result = record->prediction.result;
    std::string disagreement = swl::check_against_trie(
        b.config, tries, request, swl::admission_of(b.config, request.tenant), record->prediction);
    b.checks.check(disagreement.empty(), "model and trie disagree: %s", disagreement.c_str());
    if (result.status == swl::Status::Hit) hits[result.length]++;
  }
  b.checks.check(hits[0] > 0 && hits[32] > 0 && hits[128] > 0,
                 "lengths hit: /0 %u, /32 %u, /128 %u", hits[0], hits[32], hits[128]);
  b.checks.note("hits: /0 %u, /1 %u, /31 %u, /32 %u, /127 %u, /128 %u", hits[0], hits[1], hits[31],
                hits[32], hits[127], hits[128]);
}

void test_zero_candidates(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 8;
  swl::Config config = swl::random_config(b.build, rng(), options);
  // Tenant 1 has no active IPv6 length at all
  for (swl::BankConfig& bank : config.tenant[1].bank) bank.family[1].lengths.fill(swl::kLenUnused);
  start(b, config);
  RouteSet routes = add_routes(b, 12, rng);
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);

  std::vector<LookupRequest> requests;
  for (unsigned attempt = 0; requests.size() < 160 && attempt < 20000; attempt++) {
    LookupRequest request = random_request(b, routes, rng, 0.0);
    if (requests.size() % 8 == 0) {
      request.tenant = 1;
      request.family = 1;
    }
    swl::Prediction prediction =
        swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    if (prediction.candidates.empty()) requests.push_back(request);
  }
  b.checks.check(requests.size() == 160, "only %zu keys without a candidate", requests.size());
  for (size_t i = 0; i < 40 && i < requests.size(); i++) b.serial(requests[i]);

  b.results.ready_rate = 0.6;
  b.lookups.gap = 0.2;
  send_all(b, requests);
  finish_traffic(b);
  b.checks.check(b.memory.ar_count == 0, "%llu reads for lookups without a candidate",
                 static_cast<unsigned long long>(b.memory.ar_count));
}

void test_disabled_tenant(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  config.tenant[1].enable = false;
  config.tenant[b.tenants() - 1].enable = false;
  start(b, config);
  RouteSet routes = add_routes(b, 16, rng);
  b.program();
  credits_follow(b, 0.5);
  stress_memory(b);

  auto traffic = [&](unsigned count) {
    std::vector<LookupRequest> requests;
    for (unsigned i = 0; i < count; i++) requests.push_back(random_request(b, routes, rng, 0.7));
    send_all(b, requests);
    settle_credits(b);
    b.drain();
  };

  // Two tenants disabled
  traffic(300);
  for (unsigned t : {1u, b.tenants() - 1}) {
    uint64_t before = b.reads_seen[t];
    auto record = b.serial(b.request(t, 0, swl::random_key(0, rng)));
    b.checks.check(record && record->prediction.result.status == swl::Status::Error,
                   "disabled tenant %u lookup not predicted ERROR", t);
    b.checks.check(b.reads_seen[t] == before, "disabled tenant %u made reads", t);
  }

  // Tenant 2 disabled while its lookups wait for their reads: they complete
  // with their bank, later ones are disabled
  measure_memory(b);
  const unsigned tenant = 2 % b.tenants();
  std::vector<LookupRequest> in_flight;
  for (unsigned i = 0; i < 24; i++) in_flight.push_back(random_request(b, routes, rng, 0.9));
  for (LookupRequest& request : in_flight) request.tenant = tenant;
  send_all(b, in_flight);
  b.env.run(30);
  b.checks.check(!b.memory.idle(), "no read outstanding when tenant %u was disabled", tenant);
  set_tenant_enable(b, tenant, false);
  for (unsigned i = 0; i < 8; i++) b.send(b.request(tenant, i % 2, swl::random_key(i % 2, rng)));
  settle_credits(b);
  b.drain();
  set_tenant_enable(b, tenant, true);
  stress_memory(b);

  // Engine disabled: every tenant's lookups are disabled
  set_engine_enable(b, false);
  b.read(swl::reg::kStatus, 1u, false, "STATUS with the engine disabled");
  traffic(200);

  // Enabled again
  set_engine_enable(b, true);
  set_tenant_enable(b, 1, true);
  traffic(300);
  b.check_read_totals();

  // Lookups and credits naming a tenant the build does not have
  if (b.tenants() < 16) {
    unsigned before = static_cast<unsigned>(b.results.received);
    b.credits.push(9, 20);
    b.send(b.request(9, 0, swl::random_key(0, rng)));
    b.send(b.request(12, 1, swl::random_key(1, rng)));
    b.env.wait_until([&b] { return b.lookups.idle(); }, 1000, "requests of absent tenants");
    b.quiet(200);
    b.checks.check(b.results.received == before, "result for a request of an absent tenant");
    b.checks.check((b.expected_errors & swl::kErrBadTenant) != 0, "model did not flag BAD_TENANT");
    b.read(swl::reg::kErrTenant, 12u, false, "ERR_TENANT after the absent tenant");
  }
  b.check_err_status();
}

// Read errors on a longer and a shorter candidate, in both return orders
void test_read_errors(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 14;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (swl::BankConfig& bank : config.tenant[t].bank) {
      bank.family[0].lengths.fill(swl::kLenUnused);
      bank.family[0].lengths[0] = 32;
      bank.family[0].lengths[1] = 24;
      bank.family[0].lengths[2] = 16;
    }
  }
  start(b, config);
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);

  const unsigned tenant = 0;
  const unsigned mask_all = (1u << b.params.beats_per_bucket) - 1;
  struct Case {
    const char* name;
    unsigned hit_length;    // 0: no route
    unsigned error_length;  // candidate answered with an error
    swl::Status expected;
  };
  const Case cases[] = {
      {"longer error, shorter hit", 24, 32, swl::Status::Error},
      {"longer hit, shorter error", 32, 24, swl::Status::Hit},
      {"longer miss, shorter error", 0, 24, swl::Status::Error},
      {"longer error, shorter miss", 0, 32, swl::Status::Error},
  };

  unsigned index = 0;
  for (const Case& c : cases) {
    for (unsigned beat_case = 0; beat_case < b.params.beats_per_bucket + 1; beat_case++) {
      unsigned mask = beat_case == b.params.beats_per_bucket ? mask_all : 1u << beat_case;
      for (unsigned order = 0; order < 2; order++) {
        Key key = swl::random_key(0, rng);
        b.tables->inject_all_false_positives(tenant, 0, key);
        if (c.hit_length) {
          Route route;
          route.tenant = tenant;
          route.family = 0;
          route.prefix = key.masked(c.hit_length);
          route.length = c.hit_length;
          route.nexthop = 0x200000 + index;
          b.tables->add(route);
        }
        b.load_filters(false);
        LookupRequest request = b.request(tenant, 0, key);
        swl::Prediction clean = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
        std::map<unsigned, uint64_t> address_of;
        for (const swl::Candidate& candidate : clean.candidates) {
          address_of[candidate.length] = candidate.address;
        }
        std::set<uint64_t> distinct;
        for (const auto& [length, address] : address_of) distinct.insert(address);
        if (address_of.size() != 3 || distinct.size() != 3) {
          b.checks.note("case %s: bucket collision, key skipped", c.name);
          continue;
        }
        uint64_t error_address = address_of[c.error_length];
        uint64_t other_address = address_of[c.error_length == 32 ? 24 : 32];
        b.tables->mark_error(error_address, mask);
        // order 0: the error returns first; order 1: it returns last
        b.memory.latency_override[error_address] = order == 0 ? 5 : 120;
        b.memory.latency_override[other_address] = order == 0 ? 120 : 5;
        b.memory.latency_override[address_of[16]] = 60;

        auto record = b.serial(request);
        if (record) {
          const swl::Result& result = record->prediction.result;
          b.checks.check(result.status == c.expected, "case %s: model predicts %s",
                         c.name, swl::to_string(result).c_str());
        }
        b.read(swl::reg::kErrTenant, tenant, false, "ERR_TENANT");
        b.check_err_status();
        b.tables->memory().clear_error(error_address);
        b.memory.latency_override.clear();
        index++;
      }
    }
  }
  b.checks.note("%u error cases", index);
}

// An overflow pointer outside the tenant's window, and one inside
void test_overflow_window(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 12;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);
  start(b, config);
  RouteSet routes = add_routes(b, 8, rng);
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);
  b.memory.options.latency_max = 40;

  unsigned cases = 0;
  for (unsigned t = 0; t < b.tenants(); t++) {
    unsigned family = t % 2;
    const swl::TenantConfig& tc = b.config.tenant[t];
    uint64_t window_size = uint64_t{1} << tc.window_log2;
    // Outside: just past the window, and in another tenant's window
    const uint64_t outside[] = {tc.window_base + window_size,
                                (tc.window_base + window_size * 3) & ((uint64_t{1} << 40) - 1)};
    for (uint64_t target : outside) {
      Key key = swl::random_key(family, rng);
      b.tables->inject_all_false_positives(t, family, key);
      b.load_filters(false);
      LookupRequest request = b.request(t, family, key);
      swl::Prediction clean = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
      if (clean.candidates.empty()) continue;
      const swl::Candidate& first = clean.candidates.front();
      swl::Bucket saved = b.tables->memory().read(first.address);
      b.tables->link(first.address, target);
      auto record = b.serial(request);
      if (record) {
        b.checks.check(record->prediction.result.status == swl::Status::Error,
                       "window case: model predicts %s", swl::to_string(record->prediction.result).c_str());
        b.checks.check((record->prediction.err_causes & swl::kErrOverflowWindow) != 0,
                       "window case: model has no OVERFLOW_WINDOW");
      }
      b.read(swl::reg::kErrTenant, t, false, "ERR_TENANT");
      b.check_err_status();
      b.tables->memory().at(first.address) = saved;
      cases++;
    }

    // Inside: the overflow bucket holds the route
    Key key = swl::random_key(family, rng);
    b.tables->inject_all_false_positives(t, family, key);
    b.load_filters(false);
    LookupRequest request = b.request(t, family, key);
    swl::Prediction clean = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    if (clean.candidates.empty()) continue;
    const swl::Candidate& first = clean.candidates.front();
    uint64_t overflow = tc.window_base + (window_size >> 1) + 64 * (t + 1);
    swl::Bucket saved = b.tables->memory().read(first.address);
    b.tables->link(first.address, overflow);
    swl::Bucket& bucket = b.tables->memory().at(overflow);
    swl::Entry entry;
    entry.prefix = key.masked(first.length);
    entry.length = static_cast<uint8_t>(first.length);
    entry.tenant = static_cast<uint8_t>(t);
    entry.nexthop = 0x300000 + t;
    swl::set_entry(bucket, family, 1, entry);
    swl::BucketHeader header;
    header.entry_valid = 2;
    swl::set_header(bucket, header);
    auto record = b.serial(request);
    if (record) {
      b.checks.check(record->prediction.result.status == swl::Status::Hit &&
                         record->prediction.reads.size() >= 2,
                     "overflow hit case: model predicts %s with %zu reads",
                     swl::to_string(record->prediction.result).c_str(), record->prediction.reads.size());
    }
    b.tables->memory().at(first.address) = saved;
    b.tables->memory().erase(overflow);
    cases++;
  }

  // Random traffic over tables with natural overflow buckets
  stress_memory(b);
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < 400; i++) requests.push_back(random_request(b, routes, rng, 0.7));
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  b.checks.note("%u directed window cases", cases);
}

// Exact read list of every lookup, one lookup in flight
void serial_reads(Bench& b, unsigned budget, unsigned count) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 3;
  options.budget = budget;
  options.v4_slots = 10;
  options.v6_slots = 10;
  start(b, swl::random_config(b.build, rng(), options));
  RouteSet routes = add_routes(b, 20, rng);
  std::vector<LookupRequest> false_keys;
  add_false_positives(b, 4, rng, &false_keys);
  std::vector<uint64_t> addresses;
  for (const auto& [address, bucket] : b.tables->memory().buckets()) addresses.push_back(address);
  for (size_t i = 0; i < addresses.size(); i += 23) b.tables->mark_error(addresses[i]);
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);
  b.memory.options.latency_max = 40;
  b.memory.options.reorder = true;

  std::map<size_t, unsigned> by_reads;
  unsigned max_rounds = 0;
  for (unsigned i = 0; i < count; i++) {
    LookupRequest request;
    if (i % 3 == 0) {
      request = false_keys[rng() % false_keys.size()];
      request.tag = b.next_tag++;
    } else {
      request = random_request(b, routes, rng, 0.8);
    }
    auto record = b.serial(request);
    if (!record) break;
    by_reads[record->prediction.reads.size()]++;
    max_rounds = std::max(max_rounds, record->prediction.rounds);
    if (i % 16 == 0) b.read(swl::reg::kStatus, 3u, false, "STATUS between lookups");
  }
  b.check_read_totals();
  b.check_err_status();
  std::string histogram;
  for (const auto& [reads, lookups] : by_reads) {
    histogram += " " + std::to_string(reads) + ":" + std::to_string(lookups);
  }
  b.checks.note("reads per lookup (reads:lookups)%s, up to %u rounds", histogram.c_str(), max_rounds);
}

void test_serial_reads(Bench& b) { serial_reads(b, b.params.budget_max, 400); }

void test_budget_rounds(Bench& b) {
  serial_reads(b, 2, 200);
  // Random traffic with a budget of one
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.budget = 1;
  options.table_log2 = 16;
  start(b, swl::random_config(b.build, rng(), options));
  RouteSet routes = add_routes(b, 20, rng);
  add_false_positives(b, 4, rng);
  b.program();
  stress_memory(b);
  credits_follow(b, 0.4);
  b.results.ready_rate = 0.8;
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < 1500; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
}

// First cycle of each internal stage valid since the last clear
class StageMonitor : public Agent {
 public:
  static constexpr unsigned kStages = 6;
  explicit StageMonitor(Env& env) : env_(env) {}
  void drive(Pins&) override {}
  void sample(const Pins& pins) override {
    for (unsigned s = 0; s < kStages; s++) {
      if (((pins.stage_valid >> s) & 1) && !seen[s]) {
        seen[s] = true;
        first[s] = env_.cycle();
      }
    }
  }
  void clear() {
    seen.fill(false);
    first.fill(0);
  }
  std::array<bool, kStages> seen{};
  std::array<uint64_t, kStages> first{};

 private:
  Env& env_;
};

// Fixed latencies with an empty pipeline, stage by stage
void test_latency(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 12;
  options.budget = b.params.budget_max;
  start(b, swl::random_config(b.build, rng(), options));
  RouteSet routes = add_routes(b, 20, rng);
  b.program();
  plenty_of_credits(b);
  measure_memory(b);

  // A cycle in which the read's beat waits on RREADY low is the block's, so
  // the return side starts that many cycles before the last beat is taken
  uint64_t last_beat = 0;
  b.memory.on_beat = [&last_beat](unsigned, uint64_t, bool last, uint64_t cycle) {
    if (last) last_beat = cycle;
  };
  std::vector<uint64_t> stalls;
  b.memory.on_stall = [&stalls](unsigned, uint64_t, uint64_t cycle) { stalls.push_back(cycle); };
  StageMonitor stages(b.env);
  b.env.add(&stages);

  // Stages in path order: name and limit in cycles. The request side ends at
  // ARVALID and the return side starts at the last R beat.
  struct Stage {
    const char* name;
    unsigned limit;
    unsigned worst;
  };
  std::array<Stage, 8> path = {{
      {"request handshake to adm_valid", 1, 0},
      {"adm_valid to hashed_valid", 3, 0},
      {"hashed_valid to cand_valid", 2, 0},
      {"cand_valid to round_valid", 1, 0},
      {"round_valid to ARVALID", 3, 0},
      {"last R beat to outcome_valid", 3, 0},
      {"outcome_valid to decision_valid", 2, 0},
      {"decision_valid to result TVALID", 2, 0},
  }};
  const unsigned request_limit = 10;
  const unsigned return_limit = 7;

  unsigned measured = 0;
  unsigned worst_request = 0;
  unsigned worst_return = 0;
  unsigned attempts = 0;
  while (measured < 24 && attempts < 400) {
    attempts++;
    LookupRequest request = random_request(b, routes, rng, 0.9);
    swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    if (prediction.reads.size() != 1) continue;
    uint64_t ar_before = b.memory.ar_count;
    stages.clear();
    stalls.clear();
    auto record = b.serial(request);
    if (!record) break;
    if (b.memory.ar_count != ar_before + 1) continue;
    if (!b.checks.check(std::all_of(stages.seen.begin(), stages.seen.end(), [](bool s) { return s; }),
                        "lookup accepted at cycle %llu: a stage valid never rose",
                        static_cast<unsigned long long>(record->accept_cycle))) {
      continue;
    }
    uint64_t return_start = last_beat - stalls.size();
    std::array<uint64_t, 10> at = {record->accept_cycle, stages.first[0], stages.first[1], stages.first[2],
                                   stages.first[3], b.memory.first_arvalid_cycle, return_start, stages.first[4],
                                   stages.first[5], b.results.first_valid_cycle};
    for (unsigned s = 0; s < path.size(); s++) {
      unsigned from = s < 5 ? s : s + 1;
      int64_t cycles = static_cast<int64_t>(at[from + 1]) - static_cast<int64_t>(at[from]);
      b.checks.check(cycles >= 0 && static_cast<unsigned>(cycles) <= path[s].limit,
                     "%s: %lld cycles, limit %u", path[s].name, static_cast<long long>(cycles), path[s].limit);
      path[s].worst = std::max(path[s].worst, static_cast<unsigned>(std::max<int64_t>(cycles, 0)));
    }
    unsigned to_request = static_cast<unsigned>(b.memory.first_arvalid_cycle - record->accept_cycle);
    unsigned to_result = static_cast<unsigned>(b.results.first_valid_cycle - return_start);
    worst_request = std::max(worst_request, to_request);
    worst_return = std::max(worst_return, to_result);
    b.checks.check(to_request <= request_limit, "request handshake to ARVALID: %u cycles, limit %u", to_request,
                   request_limit);
    b.checks.check(to_result <= return_limit, "last R beat to result TVALID: %u cycles, limit %u", to_result,
                   return_limit);
    measured++;
  }
  b.env.remove(&stages);
  b.checks.check(measured >= 8, "only %u single-read lookups measured", measured);
  for (const Stage& stage : path) {
    b.checks.note("%s %u cycles (limit %u)", stage.name, stage.worst, stage.limit);
  }
  b.checks.note("request to ARVALID %u cycles (limit %u), last R beat to TVALID %u cycles (limit %u), "
                "worst of %u lookups",
                worst_request, request_limit, worst_return, return_limit, measured);

  // Keys that are candidates at every length of a family with a slot in
  // every bank, so each lookup makes one read per bank. Every read has the
  // same latency, so the last one issued returns last. The block's own time
  // is bounded by the fixed path plus one cycle per read after the first,
  // and in the small build one more for every read beyond the eight that
  // the grant budget's reserve carries back to back.
  options.v4_slots = 8;
  options.v6_slots = b.params.banks;
  start(b, swl::random_config(b.build, rng(), options));
  std::vector<LookupRequest> wide;
  for (unsigned i = 0; i < 4; i++) {
    Key key = swl::random_key(1, rng);
    b.tables->inject_all_false_positives(0, 1, key);
    wide.push_back(b.request(0, 1, key));
  }
  b.program();
  plenty_of_credits(b);
  measure_memory(b);
  b.memory.options.latency_min = 200;
  b.memory.options.latency_max = 200;
  std::map<unsigned, uint64_t> last_beat_of;
  b.memory.on_beat = [&last_beat_of](unsigned id, uint64_t, bool last, uint64_t cycle) {
    if (last) last_beat_of[id] = cycle;
  };
  unsigned wide_measured = 0;
  int64_t wide_worst = 0;
  size_t wide_reads = 0;
  for (const LookupRequest& request : wide) {
    last_beat_of.clear();
    stalls.clear();
    auto record = b.serial(request);
    if (!b.checks.check(record && !b.captured.empty(), "lookup of every length: no reads seen")) continue;
    const ArRecord* last = nullptr;
    for (const ArRecord& read : b.captured) {
      if (!last || last_beat_of[read.id] > last_beat_of[last->id]) last = &read;
    }
    size_t n = b.captured.size();
    int64_t stalled = std::count_if(stalls.begin(), stalls.end(), [&](uint64_t at) {
      return at >= last->cycle && at < last_beat_of[last->id];
    });
    int64_t own = static_cast<int64_t>(b.results.first_valid_cycle - record->accept_cycle) -
                  static_cast<int64_t>(last_beat_of[last->id] - last->cycle) + stalled;
    int64_t bound = static_cast<int64_t>(request_limit + return_limit - 1 + n);
    if (b.params.beats_per_bucket > 1 && n > 8) bound += static_cast<int64_t>(n - 8);
    b.checks.check(own <= bound, "lookup of %zu reads: %lld cycles of the block's own, bound %lld", n,
                   static_cast<long long>(own), static_cast<long long>(bound));
    wide_worst = std::max(wide_worst, own);
    wide_reads = n;
    wide_measured++;
  }
  b.checks.check(wide_measured == wide.size(), "only %u of %zu lookups of every length measured", wide_measured,
                 wide.size());
  b.checks.note("lookups of %zu reads: %lld cycles of the block's own at worst", wide_reads,
                static_cast<long long>(wide_worst));
  b.memory.on_stall = nullptr;
}

// Admission and result rates with zero-latency memory
void test_throughput(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 12;
  options.budget = b.params.budget_max;
  start(b, swl::random_config(b.build, rng(), options));
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);

  std::vector<uint64_t> result_cycles;
  b.results.on_result = [&b, &result_cycles](uint64_t word, uint64_t cycle) {
    std::string message = b.scoreboard->check(word);
    b.checks.check(message.empty(), "%s", message.c_str());
    result_cycles.push_back(cycle);
  };
  std::vector<uint64_t> accept_cycles;
  auto accept = b.lookups.on_accept;
  b.lookups.on_accept = [&accept, &accept_cycles](const LookupRequest& request, uint64_t cycle) {
    accept(request, cycle);
    accept_cycles.push_back(cycle);
  };

  // Rate over the middle of a burst, past the pipeline fill and before its drain
  auto rate = [](const std::vector<uint64_t>& cycles) {
    size_t skip = cycles.size() / 10;
    if (cycles.size() < 3 * skip + 2) return 0.0;
    uint64_t span = cycles[cycles.size() - 1 - skip] - cycles[skip];
    return span ? static_cast<double>(cycles.size() - 1 - 2 * skip) / static_cast<double>(span) : 0.0;
  };

  // Lookups without a candidate (the tables are still empty), tenants in turn
  RouteSet routes;
  std::vector<LookupRequest> requests;
  while (requests.size() < 2000) {
    LookupRequest request = random_request(b, routes, rng, 0.0);
    request.tenant = requests.size() % b.tenants();
    requests.push_back(request);
  }
  send_all(b, requests);
  b.drain();
  double admitted = rate(accept_cycles);
  double completed = rate(result_cycles);
  b.checks.check(admitted >= 0.99, "lookups admitted per cycle %.3f, expected 1", admitted);
  b.checks.check(completed >= 0.99, "results per cycle %.3f, expected 1", completed);
  b.checks.note("no candidate: %.3f lookups and %.3f results per cycle", admitted, completed);

  // One read per lookup; the small build's R channel carries a bucket in two beats
  routes = add_routes(b, 24, rng);
  b.load_filters(false);
  accept_cycles.clear();
  result_cycles.clear();
  requests.clear();
  unsigned attempts = 0;
  while (requests.size() < 1500 && attempts++ < 200000) {
    LookupRequest request = random_request(b, routes, rng, 1.0);
    request.tenant = requests.size() % b.tenants();
    if (swl::predict(b.config, b.tables->filters(), b.tables->memory(), request).reads.size() == 1) {
      requests.push_back(request);
    }
  }
  send_all(b, requests);
  b.drain();
  b.check_read_totals();
  double bound = 1.0 / b.params.beats_per_bucket;
  double one_read = rate(result_cycles);
  b.checks.check(one_read >= 0.9 * bound, "one read per lookup: %.3f results per cycle, bound %.2f",
                 one_read, bound);
  b.checks.note("one read per lookup: %.3f lookups and %.3f results per cycle, bound %.2f",
                rate(accept_cycles), one_read, bound);
}

// ARREADY low for long stretches while decided lookups still have reads queued
void test_arready_hold(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 10;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);
  for (unsigned t = 0; t < b.tenants(); t++) config.tenant[t].weight = 1;
  start(b, config);

  // Keys with a route at the longest length and false candidates below it
  std::vector<LookupRequest> keys;
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = b.config.tenant[t].bank[0].family[f];
      for (unsigned i = 0; i < 6; i++) {
        Route route;
        route.tenant = t;
        route.family = f;
        route.length = fc.lengths[0];
        route.prefix = swl::random_key(f, rng).masked(route.length);
        route.nexthop = static_cast<uint32_t>(rng() & 0xFFFFFF);
        if (!placed(b.tables->add(route))) continue;
        Key key = swl::random_key_under(route, rng);
        b.tables->inject_all_false_positives(t, f, key);
        keys.push_back(b.request(t, f, key));
      }
    }
  }
  b.program();
  plenty_of_credits(b);
  b.memory.options.latency_min = 10;
  b.memory.options.latency_max = 40;
  b.memory.options.arready_rate = 1.0;
  b.env.watchdog = 3000;

  uint64_t held_results = 0;
  uint64_t holds = 0;
  auto results = b.results.on_result;
  b.results.on_result = [&](uint64_t word, uint64_t cycle) {
    results(word, cycle);
    if (b.memory.hold_arready) held_results++;
  };
  // ARREADY pattern: 80 cycles high, then 600 low
  uint64_t phase_start = b.env.cycle();
  b.env.tick = [&] {
    uint64_t in_phase = b.env.cycle() - phase_start;
    if (!b.memory.hold_arready && in_phase >= 80) {
      b.memory.hold_arready = true;
      phase_start = b.env.cycle();
      holds++;
    } else if (b.memory.hold_arready && in_phase >= 600) {
      b.memory.hold_arready = false;
      phase_start = b.env.cycle();
    }
  };

  std::vector<LookupRequest> requests = draw_requests(b, keys, 2000, rng);
  b.lookups.gap = 0.5;
  send_all(b, requests);
  b.env.tick = nullptr;
  b.memory.hold_arready = false;
  finish_traffic(b);
  b.checks.check(held_results > 0, "no result left while ARREADY was held low");
  b.checks.note("%llu holds of 600 cycles, %llu results sent while held",
                static_cast<unsigned long long>(holds), static_cast<unsigned long long>(held_results));
}

// Every bucket linked to an overflow bucket, more primaries than read slots
void test_slot_exhaustion(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 5;
  options.budget = b.params.budget_max;
  options.v4_slots = 12;
  options.v6_slots = 12;
  start(b, swl::random_config(b.build, rng(), options));
  RouteSet routes = add_routes(b, 6, rng);
  std::vector<LookupRequest> keys;
  add_false_positives(b, 8, rng, &keys);

  for (unsigned t = 0; t < b.tenants(); t++) {
    const swl::TenantConfig& tc = b.config.tenant[t];
    uint64_t overflow_area = tc.window_base + (uint64_t{1} << (tc.window_log2 - 1));
    unsigned linked = 0;
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = tc.bank[tc.active_bank].family[f];
      for (uint64_t i = 0; i < (uint64_t{1} << fc.table_log2); i++) {
        uint64_t primary = fc.table_base + i * 64;
        if (swl::get_header(b.tables->memory().read(primary)).overflow_valid) continue;
        b.tables->link(primary, overflow_area + 64 * linked++);
      }
    }
  }
  b.program();
  plenty_of_credits(b);
  // Long latency, so that the slots run out with every overflow read
  b.memory.options.latency_min = 600;
  b.memory.options.latency_max = 900;
  b.env.watchdog = 3000;

  std::vector<LookupRequest> requests = draw_requests(b, keys, 300, rng);
  send_all(b, requests);
  finish_traffic(b);
  b.checks.check(b.memory.peak_outstanding == b.params.reads,
                 "read slots never ran out: peak %zu of %u", b.memory.peak_outstanding, b.params.reads);
  b.checks.note("%llu reads, peak %zu outstanding of %u slots",
                static_cast<unsigned long long>(b.memory.ar_count), b.memory.peak_outstanding,
                b.params.reads);
}

// Results of a tenant without credits wait; the other tenants keep going
void test_credit_backpressure(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  const unsigned contexts = b.params.contexts;
  config.tenant[0].shared_max = contexts / 5;
  start(b, config);
  RouteSet routes = add_routes(b, 16, rng);
  b.program();
  stress_memory(b);
  b.results.ready_rate = 0.5;
  b.lookups.respect_space = true;
  b.env.watchdog = 6000;

  // Credits for everyone but tenant 0
  b.env.tick = [&b] {
    if (!b.credits.idle() || b.env.uniform() >= 0.3) return;
    unsigned tenant = static_cast<unsigned>(b.env.range(1, b.tenants() - 1));
    if (b.scoreboard->pending(tenant) + 2 > b.credits.counter(tenant)) {
      b.credits.push(tenant, static_cast<unsigned>(b.env.range(1, 6)));
    }
  };

  // Tenant 0 offers lookups that never get a credit, the others some each
  size_t tenant0 = 0;
  auto phase = [&](unsigned count0, unsigned others, const char* what) {
    std::vector<LookupRequest> requests;
    for (unsigned i = 0; i < count0 + others; i++) {
      LookupRequest request = random_request(b, routes, rng, 0.6);
      if (i % 2 == 0 && i / 2 < count0) {
        request.tenant = 0;
        tenant0++;
      } else if (request.tenant == 0) {
        request.tenant = 1 + static_cast<unsigned>(rng() % (b.tenants() - 1));
      }
      requests.push_back(request);
    }
    for (const LookupRequest& request : requests) b.send(request);
    return b.env.wait_until(
        [&b, &tenant0] {
          size_t others_left = 0;
          for (unsigned t = 1; t < b.tenants(); t++) others_left += b.scoreboard->pending(t);
          return others_left == 0 && b.lookups.queued() == tenant0 - b.scoreboard->pending(0);
        },
        400000, what);
  };

  // One decided result of tenant 0 waits for a credit; one of tenant 1
  // follows it and has credits
  b.credits.push(1, 4);
  b.send(b.request(0, 0, swl::random_key(0, rng)));
  tenant0++;
  b.env.run(600);
  b.send(b.request(1, 0, swl::random_key(0, rng)));
  b.env.wait_until([&b] { return b.scoreboard->pending(1) == 0 && b.lookups.idle(); }, 2000,
                   "tenant 1 result behind a tenant 0 result without credit");

  // A few results of tenant 0 wait, then its whole quota
  phase(2, 300, "other tenants past two results without credits");
  phase(contexts + 100, 600, "other tenants past a tenant holding its quota");
  b.env.tick = nullptr;

  // Credits at last: everything drains
  b.credits.grant(0, static_cast<unsigned>(tenant0));
  finish_traffic(b);
}

// A tenant without credits fills its quota; context accounting and guarantee
// raises; credit counter saturation
// The completion arbiter's bound for tenants that are not marked (Result
// credits). Tenants 0 and 1 keep a dozen lookups in the block, so their next
// result is always decided and they stay ready. Every other tenant sends its
// next lookup only once its last result has left, so each of its lookups
// arrives with nothing of its tenant waiting and is marked. Results are taken
// in about one cycle of fifty, which keeps the output queue full and brings
// the marked tenants back within a few choices. Between two results of
// tenant 0, and of tenant 1, at most 2T - 1 results of other tenants leave.
void test_completion_bound(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  const unsigned bound = 2 * tenants - 1;
  const size_t backlog = 12;
  const uint64_t warm_up = 40;
  const uint64_t window = 400;
  start(b, swl::random_config(b.build, rng(), default_options()));
  add_routes(b, 8, rng);
  b.program();
  plenty_of_credits(b);
  zero_latency_memory(b);
  b.results.ready_rate = 0.02;

  auto lookup = [&](unsigned tenant) {
    unsigned family = static_cast<unsigned>(rng() % 2);
    return b.request(tenant, family, swl::random_key(family, rng));
  };

  // Results of other tenants since the last result of tenants 0 and 1
  uint64_t results = 0;
  bool measuring = false;
  std::vector<unsigned> others(2, 0);
  std::vector<unsigned> worst(2, 0);
  std::vector<uint64_t> own(2, 0);
  auto check = b.results.on_result;
  b.results.on_result = [&](uint64_t word, uint64_t cycle) {
    check(word, cycle);
    unsigned tenant = swl::Result::unpack(word).tenant;
    results++;
    if (results == warm_up) measuring = true;
    for (unsigned u = 0; u < 2; u++) {
      if (tenant != u) {
        others[u]++;
        continue;
      }
      if (measuring) {
        worst[u] = std::max(worst[u], others[u]);
        own[u]++;
      }
      others[u] = 0;
    }
  };

  b.env.tick = [&] {
    if (!b.lookups.idle()) return;
    for (unsigned t = 2; t < tenants; t++) {
      if (b.scoreboard->pending(t) == 0) {
        b.send(lookup(t));
        return;
      }
    }
    for (unsigned u = 0; u < 2; u++) {
      if (b.scoreboard->pending(u) < backlog) {
        b.send(lookup(u));
        return;
      }
    }
  };

  b.env.wait_until([&] { return results >= warm_up + window; }, 200 * window, "results at a low rate");

  // A tenant left waiting at the end counts too
  measuring = false;
  for (unsigned u = 0; u < 2; u++) {
    worst[u] = std::max(worst[u], others[u]);
    b.checks.check(worst[u] <= bound, "tenant %u, not marked, waited for %u results of others, bound %u", u,
                   worst[u], bound);
  }
  b.checks.note("results of others between two of tenant 0: %u at most, of tenant 1: %u, bound %u "
                "(%llu and %llu results of their own in %llu)",
                worst[0], worst[1], bound, static_cast<unsigned long long>(own[0]),
                static_cast<unsigned long long>(own[1]), static_cast<unsigned long long>(window));
  b.results.on_result = check;
  b.results.ready_rate = 1.0;
  finish_traffic(b);
}

void test_credit_quota(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  const unsigned contexts = b.params.contexts;
  const unsigned shared_max = contexts / 5;
  config.tenant[0].shared_max = shared_max;
  start(b, config);
  RouteSet routes = add_routes(b, 16, rng);
  b.program();
  stress_memory(b);
  b.lookups.respect_space = true;

  const swl::TenantConfig& tc0 = b.config.tenant[0];
  uint32_t guarantee_sum = 0;
  for (unsigned t = 0; t < b.tenants(); t++) guarantee_sum += b.config.tenant[t].guarantee;
  const uint32_t shared = std::min(shared_max, contexts - guarantee_sum);

  const unsigned flood = contexts + 100;
  for (unsigned i = 0; i < flood; i++) {
    LookupRequest request = random_request(b, routes, rng, 0.6);
    request.tenant = 0;
    b.send(request);
  }
  b.env.wait_until([&] { return b.scoreboard->pending(0) >= tc0.guarantee + shared + 3; }, 100000,
                   "tenant 0 filling its quota");
  b.env.run(1500);

  // The ingress queue holds the rest: three or four, as the source stops
  // offering once ingress_space drops
  uint64_t held = b.scoreboard->pending(0);
  b.checks.check(held >= tc0.guarantee + shared + 3 && held <= tc0.guarantee + shared + 4,
                 "tenant 0 holds %llu lookups, expected guarantee %u + shared %u + 3 or 4 queued",
                 static_cast<unsigned long long>(held), tc0.guarantee, shared);
  b.checks.check(b.results.received == 0, "results of a tenant without credits");
  b.read(swl::reg::tenant(0, swl::reg::kCharged), tc0.guarantee, false, "CHARGED of tenant 0");
  b.read(swl::reg::kSharedInUse, shared, false, "SHARED_IN_USE");
  b.read(swl::reg::tenant(0, swl::reg::kTenantStatus), 1u << tc0.active_bank, false,
         "TENANT_STATUS of tenant 0");
  b.read(swl::reg::kStatus, 2u, false, "STATUS with lookups held");
  b.checks.check(!(b.env.pins().ingress_space & 1), "tenant 0 ingress_space high with a full queue");

  // The other tenants keep being admitted and answered, and tenant 0 admits
  // nothing more
  const uint64_t held_alone = b.scoreboard->pending(0);
  const unsigned other_count = 400;
  for (unsigned t = 1; t < b.tenants(); t++) b.credits.grant(t, other_count);
  for (unsigned i = 0; i < other_count; i++) {
    LookupRequest request = random_request(b, routes, rng, 0.6);
    if (request.tenant == 0) request.tenant = 1 + static_cast<unsigned>(rng() % (b.tenants() - 1));
    b.send(request);
  }
  auto others_done = [&b] {
    uint64_t accepted = 0;
    for (unsigned t = 1; t < b.tenants(); t++) {
      if (b.scoreboard->pending(t)) return false;
      accepted += b.scoreboard->statistics(t).lookups;
    }
    return accepted == other_count;
  };
  b.env.wait_until(others_done, 200000, "other tenants beside a tenant holding its quota without credits");
  b.checks.check(b.scoreboard->pending(0) == held_alone && b.scoreboard->statistics(0).lookups == held_alone,
                 "tenant 0 went from %llu to %zu lookups held, %llu accepted, while the others ran",
                 static_cast<unsigned long long>(held_alone), b.scoreboard->pending(0),
                 static_cast<unsigned long long>(b.scoreboard->statistics(0).lookups));
  b.read(swl::reg::tenant(0, swl::reg::kCharged), tc0.guarantee, false, "CHARGED of tenant 0 after the others");

  // A context is freed only after the last read of its lookup returns, so
  // the others' shared contexts can still be held after their results
  uint64_t release_deadline = b.env.cycle() + 5000;
  while (b.read(swl::reg::kSharedInUse) != shared && b.env.cycle() < release_deadline) b.env.run(16);
  b.read(swl::reg::kSharedInUse, shared, false, "SHARED_IN_USE after the others' reads returned");

  // Guarantee raises are checked against the shared contexts in use
  uint32_t others = guarantee_sum - tc0.guarantee - b.config.tenant[1].guarantee;
  uint32_t room = contexts - shared - tc0.guarantee - others;
  b.write(swl::reg::tenant(1, swl::reg::kGuarantee), room + 1, true, "GUARANTEE raise over C");
  b.write(swl::reg::tenant(1, swl::reg::kGuarantee), room, false, "GUARANTEE raise to C");
  // A lowered guarantee still counts while CHARGED is above it
  b.write(swl::reg::tenant(0, swl::reg::kGuarantee), 0, false, "GUARANTEE lowered under CHARGED");
  b.write(swl::reg::tenant(2, swl::reg::kGuarantee), b.config.tenant[2].guarantee + 1, true,
          "GUARANTEE raise with CHARGED above a lowered guarantee");
  b.write(swl::reg::tenant(1, swl::reg::kGuarantee), b.config.tenant[1].guarantee, false,
          "GUARANTEE restored");
  b.write(swl::reg::tenant(0, swl::reg::kGuarantee), tc0.guarantee, false, "GUARANTEE restored");

  // Credits at last, with result backpressure
  b.results.ready_rate = 0.5;
  credits_follow(b, 0.5, 16);
  b.env.wait_until([&b] { return b.lookups.idle(); }, 400000, "remaining lookups of tenant 0");
  finish_traffic(b);
  b.read(swl::reg::kSharedInUse, 0u, false, "SHARED_IN_USE when idle");
  b.read(swl::reg::tenant(0, swl::reg::kCharged), 0u, false, "CHARGED when idle");

  // Credit counter saturation. Tenant 2's counter is brought to 65,535
  // exactly, which is no overflow, and a transfer of one in the cycle of a
  // result handshake keeps it there. TREADY is held high for these steps,
  // because a handshake that misses the transfer's cycle is another case.
  b.env.tick = nullptr;
  b.results.ready_rate = 1.0;
  const unsigned full = 2;
  const unsigned early = 1;
  auto fill_counter = [&b](unsigned tenant) {
    b.credits.grant(tenant, 65535 - b.credits.counter(tenant));
    b.env.wait_until([&b] { return b.credits.idle(); }, 2000, "credit transfers");
    b.checks.check(!b.credits.overflowed && b.credits.counter(tenant) == 65535,
                   "bench counter of tenant %u at %u", tenant, b.credits.counter(tenant));
  };
  auto hold_result = [&b, &rng](unsigned tenant) {
    b.results.hold_low = true;
    b.send(b.request(tenant, 0, swl::random_key(0, rng)));
    b.env.wait_until([&b] { return b.env.pins().result_valid; }, 4000, "result held by TREADY");
  };
  fill_counter(full);
  hold_result(full);
  b.results.hold_low = false;
  b.credits.push(full, 1);
  uint64_t transfers = b.credits.transfers;
  uint64_t received = b.results.received;
  b.env.step();
  b.checks.check(b.credits.transfers == transfers + 1 && b.results.received == received + 1,
                 "credit transfer and result handshake not in one cycle");
  b.checks.check(!b.credits.overflowed && b.credits.counter(full) == 65535,
                 "bench counter %u after a transfer in the cycle of a handshake", b.credits.counter(full));
  b.drain(20000);
  b.check_err_status();

  // A transfer of one in the cycle before the handshake saturates the
  // counter, and the handshake then leaves 65,534. We count that out with
  // lookups of the tenant disabled, which need no reads.
  fill_counter(early);
  hold_result(early);
  b.credits.push(early, 1);
  transfers = b.credits.transfers;
  received = b.results.received;
  b.env.step();
  b.checks.check(b.credits.transfers == transfers + 1 && b.results.received == received,
                 "credit transfer alone in its cycle");
  b.results.hold_low = false;
  b.env.step();
  b.checks.check(b.results.received == received + 1, "result handshake in the cycle after the transfer");
  b.checks.check(b.credits.overflowed && b.credits.counter(early) == 65534,
                 "bench counter %u after a transfer in the cycle before a handshake", b.credits.counter(early));
  b.drain(20000);
  b.read(swl::reg::kErrTenant, early, false, "ERR_TENANT after a transfer ahead of a handshake");
  b.check_err_status();
  b.write(swl::reg::tenant(early, swl::reg::kTenantCtrl), b.config.tenant[early].active_bank << 1, false,
          "TENANT_CTRL disable");
  b.config.tenant[early].enable = false;
  received = b.results.received;
  for (unsigned i = 0; i < 65535; i++) b.send(b.request(early, 0, swl::random_key(0, rng)));
  b.env.wait_until([&] { return b.results.received - received >= 65534; }, 200000,
                   "results on a saturated counter");
  b.env.run(500);
  b.checks.check(b.results.received - received == 65534, "%llu results on a counter of 65,534",
                 static_cast<unsigned long long>(b.results.received - received));
  b.credits.push(early, 1);
  b.drain(20000);

  // A transfer past 65,535 saturates. No latency is given from the transfer
  // to its error bit, so we wait for irq_o before reading ERR_TENANT. Then
  // 250 more results must leave, where a counter that wrapped would hold 199.
  b.write(swl::reg::kIrqMask, swl::kErrCreditOverflow, false, "IRQ_MASK");
  b.credits.push(full, 200);
  b.env.wait_until([&b] { return b.credits.idle(); }, 2000, "credit transfers");
  b.checks.check(b.credits.overflowed, "bench saw no credit saturation");
  uint64_t transfer_cycle = b.env.cycle() - 1;
  while (!b.env.pins().irq && b.env.cycle() - transfer_cycle < 1000) b.env.step();
  if (b.checks.check(b.env.pins().irq, "irq_o low 1,000 cycles after a saturating credit transfer")) {
    b.checks.note("irq_o seen %llu cycles after the saturating transfer",
                  static_cast<unsigned long long>(b.env.cycle() - 1 - transfer_cycle));
  }
  b.read(swl::reg::kErrTenant, full, false, "ERR_TENANT after credit overflow");
  b.check_err_status(swl::kErrCreditOverflow);
  b.checks.check(!b.env.pins().irq, "irq_o high after ERR_STATUS was cleared");
  uint64_t before = b.results.received;
  for (unsigned i = 0; i < 250; i++) {
    const std::vector<Route>* list = routes.find(full, i % 2);
    Key key = list && i % 4 < 2 ? swl::random_key_under((*list)[rng() % list->size()], rng)
                                : swl::random_key(i % 2, rng);
    b.send(b.request(full, i % 2, key));
  }
  finish_traffic(b);
  b.checks.check(b.results.received == before + 250, "%llu results after the saturation, expected 250",
                 static_cast<unsigned long long>(b.results.received - before));
}

// An update command offered from the first cycle after reset and held until
// it is taken or the next reset. The command has no valid opcode, so the
// update engine answers it with ERR_OPCODE at the check step and writes
// nothing. The agent takes every response, so the port monitor must leave
// the update ports to it.
class UpdateOffer : public Agent {
 public:
  // Tag 0x5A5A, tenant 0, ERR_OPCODE, step check
  static constexpr uint32_t kResponse = 0x5A5Au | (8u << 20) | (1u << 24);

  explicit UpdateOffer(Env& env) : env_(env) {}
  void drive(Pins& pins) override {
    pins.update_rsp_ready = true;
    pins.update_valid = offering;
    if (!offering) return;
    pins.update_data.fill(0);
    pins.update_data[0] = 0x5A5Au << 4;
  }
  void sample(const Pins& pins) override {
    if (!ports_open(env_)) return;
    if (pins.awvalid || pins.wvalid) env_.checks().fail("bucket write for a command without an opcode");
    if (pins.update_rsp_valid) {
      responses++;
      env_.checks().check(pins.update_rsp == kResponse, "update response 0x%08x, expected 0x%08x",
                          pins.update_rsp, kResponse);
    }
    if (!offering || !pins.update_ready) return;
    offering = false;
    accepted_edge = env_.edges_since_reset();
  }
  void reset() override {
    offering = false;
    responses = 0;
  }

  bool offering = false;
  uint64_t accepted_edge = 0;
  unsigned responses = 0;

 private:
  Env& env_;
};

// Credits, an APB read, lookups of one tenant and an update command, offered
// at the release of rst_ni or in the first cycle the ports may accept. Each
// must complete in its first possible cycle.
void first_transfers(Bench& b, UpdateOffer& update, std::mt19937_64& rng, unsigned tenant, unsigned credits,
                     bool at_release, const std::string& what) {
  if (!at_release) {
    while (b.env.edges_since_reset() < 3) b.env.step();
  }
  uint64_t offer_edge = b.env.edges_since_reset();
  b.credits.push(tenant, credits);
  ApbOp op;
  op.address = swl::reg::kId;
  op.expect_data = id_value(b.params);
  op.expect_error = false;
  op.exact_wait = !at_release;
  op.early = true;
  op.what = what + ": ID read";
  uint64_t apb_edge = 0;
  op.done = [&b, &apb_edge](bool, uint32_t) { apb_edge = b.env.edges_since_reset(); };
  b.apb.push(op);
  uint64_t accept_edge = 0;
  auto accept = b.lookups.on_accept;
  b.lookups.on_accept = [&](const LookupRequest& request, uint64_t cycle) {
    if (accept_edge == 0) accept_edge = b.env.edges_since_reset();
    accept(request, cycle);
  };
  // The ingress queue holds four; no context is granted before GUARANTEE
  // or SHARED_MAX is written. The source offers without gaps, so that the
  // first lookup is on the port in the first cycle it may be taken.
  const double gap = b.lookups.gap;
  b.lookups.gap = 0.0;
  for (unsigned i = 0; i < 4; i++) b.send(b.request(tenant, i % 2, swl::random_key(i % 2, rng)));
  update.offering = true;
  update.accepted_edge = 0;

  b.env.wait_until([&b] { return b.apb.idle() && b.lookups.idle() && b.credits.idle(); }, 200,
                   "first transfers");
  b.lookups.on_accept = accept;
  b.lookups.gap = gap;
  b.env.run(8);
  b.checks.check(b.credits.first_transfer_edge == 3, "%s: credit transfer at edge %llu after reset, expected 3",
                 what.c_str(), static_cast<unsigned long long>(b.credits.first_transfer_edge));
  b.checks.check(accept_edge == 3, "%s: first lookup accepted at edge %llu, expected 3", what.c_str(),
                 static_cast<unsigned long long>(accept_edge));
  if (!at_release) {
    b.checks.check(apb_edge == offer_edge + 2, "%s: APB access done at edge %llu, expected %llu", what.c_str(),
                   static_cast<unsigned long long>(apb_edge), static_cast<unsigned long long>(offer_edge + 2));
  }
  // The command port takes the command in its first open cycle like every
  // other port, and the command is answered once
  b.checks.check(!update.offering && update.accepted_edge == 3, "%s: update command accepted at edge %llu, "
                 "expected 3", what.c_str(), static_cast<unsigned long long>(update.accepted_edge));
  b.env.wait_until([&update] { return update.responses > 0; }, 400, "update response after reset");
  b.env.run(16);
  b.checks.check(update.responses == 1, "%s: %u update responses, expected 1", what.c_str(), update.responses);
  b.expected_errors |= swl::kErrUpdate;
}

// Lookups that read memory from the first cycles after reset, while the
// block may still be filling its free lists, and for long after. Only the
// registers that tenant 1 needs are written, with the matrix left at zero.
void reads_from_reset(Bench& b, std::mt19937_64& rng) {
  b.reset(4);
  swl::Config config(b.build);
  swl::TenantConfig& tc = config.tenant[1];
  tc.window_base = uint64_t{1} << 32;
  tc.window_log2 = 32;
  tc.guarantee = b.params.contexts / 2;
  swl::FamilyConfig& v4 = tc.bank[0].family[0];
  v4.lengths[0] = 32;
  v4.lengths[1] = 24;
  v4.table_base = tc.window_base;
  v4.table_log2 = 2;
  v4.salt = rng();
  tc.bank[0].budget = 1;
  tc.enable = true;
  config.enable = true;
  b.use_config(config);
  RouteSet routes;
  for (unsigned i = 0; i < 3; i++) {
    Route route = swl::random_route(b.config, 1, 0, rng);
    if (placed(b.tables->add(route))) routes.add(route);
  }
  b.load_filters(false);

  const std::vector<swl::ApbWrite> writes = {
      {swl::reg::tenant(1, swl::reg::kWindowHi), 1},
      {swl::reg::tenant(1, swl::reg::kWindowLog2), 32},
      {swl::reg::family(1, 0, 0, swl::reg::kLengths), 0xFFFF1820u},
      {swl::reg::family(1, 0, 0, swl::reg::kTableHi), 1},
      {swl::reg::family(1, 0, 0, swl::reg::kTableLog2), 2},
      {swl::reg::family(1, 0, 0, swl::reg::kSaltLo), static_cast<uint32_t>(v4.salt)},
      {swl::reg::family(1, 0, 0, swl::reg::kSaltHi), static_cast<uint32_t>(v4.salt >> 32)},
      {swl::reg::budget(1, 0), 1},
      {swl::reg::tenant(1, swl::reg::kGuarantee), tc.guarantee},
      {swl::reg::tenant(1, swl::reg::kTenantCtrl), 1},
      {swl::reg::kCtrl, 1},
  };
  for (const swl::ApbWrite& write : writes) {
    ApbOp op;
    op.write = true;
    op.address = write.address;
    op.data = write.data;
    op.expect_error = false;
    op.what = "programming from reset";
    b.apb.push(op);
  }
  b.apb_wait();
  const uint64_t first_edge = b.env.edges_since_reset();

  // Credit transfers and APB reads keep going beside the lookups
  credits_follow(b, 1.0, 4);
  auto credit_tick = b.env.tick;
  b.env.tick = [&b, credit_tick] {
    credit_tick();
    if (!b.apb.idle()) return;
    ApbOp op;
    op.address = swl::reg::tenant(1, swl::reg::kCharged);
    op.expect_error = false;
    op.what = "CHARGED beside lookups from reset";
    b.apb.push(op);
  };
  uint64_t first_ar_edge = 0;
  auto on_ar = b.memory.on_ar;
  b.memory.on_ar = [&](const ArRecord& record) {
    if (!first_ar_edge) first_ar_edge = b.env.edges_since_reset();
    on_ar(record);
  };
  std::vector<LookupRequest> requests;
  const std::vector<Route>* list = routes.find(1, 0);
  for (unsigned i = 0; i < 1500; i++) {
    Key key = list && i % 3 != 0 ? swl::random_key_under((*list)[rng() % list->size()], rng)
                                 : swl::random_key(0, rng);
    requests.push_back(b.request(1, 0, key));
  }
  send_all(b, requests);
  finish_traffic(b);
  b.memory.on_ar = on_ar;
  // With the matrix at zero every key is a candidate, so the first lookup
  // reads as soon as an empty pipeline allows. That is 12 cycles with a
  // budget of at least NB and 13 with the budget of one used here, since
  // the round then leaves two cycles after the candidates.
  const uint64_t to_read = tc.bank[0].budget >= b.params.banks ? 12 : 13;
  b.checks.check(first_ar_edge > 0 && first_ar_edge <= first_edge + to_read,
                 "first read at edge %llu after reset, first lookup offered at edge %llu, limit %llu",
                 static_cast<unsigned long long>(first_ar_edge), static_cast<unsigned long long>(first_edge),
                 static_cast<unsigned long long>(to_read));
  b.checks.note("lookups from edge %llu after reset, first read at edge %llu, %llu reads up to edge %llu",
                static_cast<unsigned long long>(first_edge), static_cast<unsigned long long>(first_ar_edge),
                static_cast<unsigned long long>(b.memory.ar_count),
                static_cast<unsigned long long>(b.env.edges_since_reset()));
}

// Transfers on every port in the first cycles after reset
void test_reset_first_cycle(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  b.use_config(swl::Config(b.build));
  b.results.ready_rate = 1.0;
  zero_latency_memory(b);
  b.ports.check_bready = true;
  UpdateOffer update(b.env);
  b.env.add(&update);
  b.ports.update_agents = true;

  for (unsigned round = 0; round < 2; round++) {
    b.reset(4);
    b.config = swl::Config(b.build);
    // Round 0 offers everything from the first cycle with rst_ni high and
    // holds it until accepted; round 1 offers it in the first cycle the
    // ports may accept
    first_transfers(b, update, rng, 0, 3, round == 0, "round " + std::to_string(round));

    // Tenant 0 stays disabled: ERROR results, three for the first credits,
    // then two more once two further credits arrive
    b.config.tenant[0].guarantee = 4;
    b.write(swl::reg::tenant(0, swl::reg::kGuarantee), 4, false, "GUARANTEE");
    b.send(b.request(0, 0, swl::random_key(0, rng)));
    b.env.run(400);
    b.checks.check(b.results.received == 3, "round %u: %llu results with 3 credits", round,
                   static_cast<unsigned long long>(b.results.received));
    b.credits.push(0, 2);
    b.drain(5000);
    b.checks.check(b.results.received == 5, "round %u: %llu results with 5 credits", round,
                   static_cast<unsigned long long>(b.results.received));
    b.results.received = 0;
  }

  // Reads from the first cycles after reset, through the end of any
  // free-list initialization
  reads_from_reset(b, rng);

  // Normal operation afterwards
  start(b, swl::random_config(b.build, rng(), default_options()));
  b.env.remove(&update);
  b.ports.update_agents = false;
  RouteSet routes = add_routes(b, 16, rng);
  b.program();
  stress_memory(b);
  credits_follow(b, 0.4);
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < 300; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
}

// Reset in the middle of traffic, then the same block is used again
void test_reset_mid_traffic(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  UpdateOffer update(b.env);
  b.env.add(&update);
  b.ports.update_agents = true;
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  start(b, config);
  RouteSet routes = add_routes(b, 20, rng);
  add_false_positives(b, 2, rng);
  b.program();
  stress_memory(b);
  b.results.ready_rate = 0.7;
  b.lookups.gap = 0.2;

  for (unsigned round = 0; round < 4; round++) {
    credits_follow(b, 0.3);
    for (unsigned i = 0; i < 400; i++) b.send(random_request(b, routes, rng, 0.6));
    uint64_t stop = b.env.cycle() + b.env.range(300, 1500);
    b.env.wait_until([&] { return b.env.cycle() >= stop || b.lookups.idle(); }, 20000, "traffic");
    b.checks.note("round %u: reset with %zu reads outstanding, %zu results pending", round,
                  b.memory.outstanding(), b.scoreboard->pending());
    b.env.tick = nullptr;

    // Everything in flight is discarded, configuration included. The
    // memory and the stream partners are reset with the block.
    b.reset(3 + round);
    swl::Config saved = b.config;
    b.config = swl::Config(b.build);
    // Every port is used in its first possible cycle. Lookups see the reset
    // configuration: the tenant is disabled and has no context until
    // GUARANTEE is written.
    first_transfers(b, update, rng, 1, 4, round % 2 == 0, "reset " + std::to_string(round));
    b.config.tenant[1].guarantee = 2;
    b.write(swl::reg::tenant(1, swl::reg::kGuarantee), 2, false, "GUARANTEE after reset");
    b.drain(5000);
    b.read(swl::reg::kCtrl, 0u, false, "CTRL after reset");
    b.read(swl::reg::tenant(1, swl::reg::kTenantCtrl), 0u, false, "TENANT_CTRL after reset");
    b.read(swl::reg::kErrStatus, swl::kErrUpdate, false, "ERR_STATUS after reset and a command without an opcode");

    b.config = saved;
    b.program();
    settle_credits(b);
  }

  credits_follow(b, 0.3);
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < 600; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  b.env.remove(&update);
  b.ports.update_agents = false;
}

// Every counter of every tenant reads zero
void expect_zero_statistics(Bench& b, const char* when) {
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned counter = 0; counter < swl::kStatCount; counter++) {
      swl::Stat stat = static_cast<swl::Stat>(counter);
      uint64_t value = b.read_counter(t, stat);
      b.checks.check(value == 0, "tenant %u %s counter %llu %s, expected 0", t, swl::to_string(stat),
                     static_cast<unsigned long long>(value), when);
    }
  }
}

// A counter's LO word with the cycle after its access; the HI word follows
uint64_t timed_counter(Bench& b, unsigned tenant, swl::Stat stat, uint64_t& cycle) {
  uint16_t address = swl::reg::stat(tenant, swl::stat_offset(stat));
  uint32_t low = b.read(address, {}, false, swl::to_string(stat));
  cycle = b.env.cycle();
  uint32_t high = b.read(static_cast<uint16_t>(address + 4), {}, false, swl::to_string(stat));
  return (static_cast<uint64_t>(high & 0xFFFF) << 32) | low;
}

// Per-tenant statistics: lookups, reads and false-positive reads against the
// model, the clear, LO and HI words read under traffic, the stall counters
// by bounds the testbench can see, and a reset in mid-traffic
void test_statistics(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  // Tenant 0 holds at most eight contexts
  const unsigned quota = 8;
  config.tenant[0].guarantee = quota / 2;
  config.tenant[0].shared_max = quota / 2;
  start(b, config);
  RouteSet routes = add_routes(b, 16, rng);
  add_false_positives(b, 3, rng);
  std::vector<uint64_t> addresses;
  for (const auto& [address, bucket] : b.tables->memory().buckets()) addresses.push_back(address);
  for (size_t i = 0; i < addresses.size(); i += 41) b.tables->mark_error(addresses[i]);
  // Tenant 1's buckets all link to an empty overflow bucket, so each of its
  // false positives costs two reads
  const swl::TenantConfig& linked = b.config.tenant[1];
  uint64_t spare = linked.window_base + (uint64_t{1} << (linked.window_log2 - 1));
  for (unsigned f = 0; f < 2; f++) {
    const swl::FamilyConfig& fc = linked.bank[linked.active_bank].family[f];
    for (uint64_t i = 0; i < (uint64_t{1} << fc.table_log2); i++) {
      uint64_t address = fc.table_base + 64 * i;
      if (swl::get_header(b.tables->memory().read(address)).overflow_valid) continue;
      b.tables->link(address, spare);
      spare += 64;
    }
  }
  // The run starts from a random state, so every filter word is loaded
  b.program(true);
  expect_zero_statistics(b, "from reset");

  // Exact counts after random traffic
  stress_memory(b);
  b.lookups.gap = 0.2;
  b.results.ready_rate = 0.8;
  credits_follow(b, 0.4);
  std::vector<LookupRequest> requests;
  for (unsigned i = 0; i < 800; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  b.check_statistics();
  for (unsigned t = 0; t < tenants; t++) {
    for (swl::Stat stat : {swl::Stat::AdmissionStalls, swl::Stat::CreditStalls}) {
      uint64_t value = b.read_counter(t, stat);
      b.checks.check(value <= b.env.edges_since_reset(), "tenant %u %s %llu, more than the %llu cycles since reset",
                     t, swl::to_string(stat), static_cast<unsigned long long>(value),
                     static_cast<unsigned long long>(b.env.edges_since_reset()));
    }
  }

  // Clear: written with 1 it zeroes the tenant's counters, written with 0 it
  // changes nothing
  b.clear_statistics(1);
  b.write(swl::reg::stat(2, swl::reg::kStatClear), 0, false, "statistics clear written with 0");
  for (swl::Stat stat : {swl::Stat::AdmissionStalls, swl::Stat::CreditStalls}) {
    uint64_t value = b.read_counter(1, stat);
    b.checks.check(value == 0, "tenant 1 %s %llu after its clear", swl::to_string(stat),
                   static_cast<unsigned long long>(value));
  }
  b.check_statistics();

  // Tenant 0 uses up the credits it has left, then every tenant is cleared
  b.env.tick = nullptr;
  for (unsigned i = b.credits.counter(0); i > 0; i--) b.send(random_request(b, routes, rng, 0.6, 1));
  finish_traffic(b);
  b.checks.check(b.credits.counter(0) == 0, "tenant 0 still has %u credits", b.credits.counter(0));
  for (unsigned t = 0; t < tenants; t++) b.clear_statistics(t);
  expect_zero_statistics(b, "after the clear");

  // Stall counters. Tenant 0 never gets a credit; the others always hold
  // plenty and never run out of contexts, so they never stall.
  b.env.tick = nullptr;
  zero_latency_memory(b);
  b.memory.options.latency_max = 20;
  b.lookups.gap = 0.0;
  b.results.ready_rate = 1.0;
  b.lookups.respect_space = true;
  for (unsigned t = 1; t < tenants; t++) b.credits.grant(t, 4000);
  b.env.wait_until([&b] { return b.credits.idle(); }, 10000, "credit transfers");
  b.env.tick = [&] {
    if (b.lookups.queued() == 0 && b.env.uniform() < 0.3) {
      LookupRequest request = random_request(b, routes, rng, 0.6);
      if (request.tenant == 0) request.tenant = 1 + static_cast<unsigned>(rng() % (tenants - 1));
      b.send(request);
    }
  };

  // One lookup of tenant 0 with one read. It is decided after the read's
  // last beat and within the 8 cycles of the fixed path, and from then on
  // every cycle is a credit stall.
  LookupRequest first = random_request(b, routes, rng, 0.6, 1);
  for (unsigned attempt = 0; attempt < 1000; attempt++) {
    if (swl::predict(b.config, b.tables->filters(), b.tables->memory(), first).reads.size() == 1) break;
    first = random_request(b, routes, rng, 0.6, 1);
  }
  int first_id = -1;
  uint64_t first_beat = 0;
  auto on_ar = b.memory.on_ar;
  auto on_beat = b.memory.on_beat;
  b.memory.on_ar = [&](const ArRecord& record) {
    if (b.tenant_of(record.address) == 0) first_id = static_cast<int>(record.id);
    on_ar(record);
  };
  b.memory.on_beat = [&](unsigned id, uint64_t address, bool last, uint64_t cycle) {
    if (last && static_cast<int>(id) == first_id && !first_beat) first_beat = cycle;
    if (on_beat) on_beat(id, address, last, cycle);
  };
  b.send(first);
  b.env.run(300);
  b.memory.on_ar = on_ar;
  b.memory.on_beat = on_beat;
  uint64_t cycle_a = 0;
  uint64_t cycle_b = 0;
  const uint64_t credit_first = timed_counter(b, 0, swl::Stat::CreditStalls, cycle_a);
  const uint64_t since = first_beat ? cycle_a - first_beat : 0;
  // The count a read returns stops two cycles before its setup cycle, and
  // cycle_a comes three cycles after that setup cycle
  b.checks.check(first_beat && credit_first + 3 <= since && credit_first + 8 + 6 >= since,
                 "tenant 0 credit stalls %llu, %llu cycles after the last beat of its only read",
                 static_cast<unsigned long long>(credit_first), static_cast<unsigned long long>(since));
  uint64_t admission_a = b.read_counter(0, swl::Stat::AdmissionStalls);
  b.checks.check(admission_a == 0, "tenant 0 admission stalls %llu with one lookup in flight",
                 static_cast<unsigned long long>(admission_a));

  // Its whole quota, then three more that wait in its ingress queue
  for (unsigned i = 0; i < quota + 2; i++) b.send(random_request(b, routes, rng, 0.6, 1));
  b.env.wait_until([&b] { return b.scoreboard->statistics(0).lookups == quota + 3; }, 20000,
                   "tenant 0 past its quota");
  b.env.run(400);
  admission_a = timed_counter(b, 0, swl::Stat::AdmissionStalls, cycle_a);
  uint64_t credit_a = timed_counter(b, 0, swl::Stat::CreditStalls, cycle_b);
  uint64_t credit_cycle_a = cycle_b;
  b.env.run(1000);
  uint64_t admission_b = timed_counter(b, 0, swl::Stat::AdmissionStalls, cycle_b);
  b.checks.check(admission_a > 0 && admission_b - admission_a == cycle_b - cycle_a,
                 "tenant 0 admission stalls rose by %llu in %llu cycles with its quota held and lookups queued",
                 static_cast<unsigned long long>(admission_b - admission_a),
                 static_cast<unsigned long long>(cycle_b - cycle_a));
  uint64_t credit_b = timed_counter(b, 0, swl::Stat::CreditStalls, cycle_b);
  b.checks.check(credit_b - credit_a == cycle_b - credit_cycle_a,
                 "tenant 0 credit stalls rose by %llu in %llu cycles without a credit",
                 static_cast<unsigned long long>(credit_b - credit_a),
                 static_cast<unsigned long long>(cycle_b - credit_cycle_a));
  b.checks.check(b.scoreboard->pending(0) == quota + 3, "tenant 0 holds %zu lookups, expected %u",
                 b.scoreboard->pending(0), quota + 3);
  b.checks.note("tenant 0 without credits: %llu credit stalls %llu cycles after its first read returned, admission "
                "stalls up by %llu and credit stalls by %llu between two reads of each, 1,000 cycles apart",
                static_cast<unsigned long long>(credit_first), static_cast<unsigned long long>(since),
                static_cast<unsigned long long>(admission_b - admission_a),
                static_cast<unsigned long long>(credit_b - credit_a));

  // Credits at last; afterwards nothing stalls
  b.env.tick = nullptr;
  b.credits.grant(0, quota + 3);
  finish_traffic(b);
  admission_a = timed_counter(b, 0, swl::Stat::AdmissionStalls, cycle_a);
  credit_a = timed_counter(b, 0, swl::Stat::CreditStalls, cycle_a);
  b.env.run(200);
  b.checks.check(b.read_counter(0, swl::Stat::AdmissionStalls) == admission_a &&
                     b.read_counter(0, swl::Stat::CreditStalls) == credit_a,
                 "tenant 0 stall counters moved while it was idle");
  for (unsigned t = 1; t < tenants; t++) {
    for (swl::Stat stat : {swl::Stat::AdmissionStalls, swl::Stat::CreditStalls}) {
      uint64_t value = b.read_counter(t, stat);
      b.checks.check(value == 0, "tenant %u never waited and has %llu %s", t,
                     static_cast<unsigned long long>(value), swl::to_string(stat));
    }
  }
  b.check_statistics();
  b.lookups.respect_space = false;

  // LO and HI words read back to back under traffic. Each value must lie
  // between what the testbench has seen and never fall; the counters cannot
  // reach bit 32 here, so every HI word must return the zero its LO read
  // captured, even with another counter's LO read in between.
  for (unsigned t = 0; t < tenants; t++) b.clear_statistics(t);
  std::vector<uint64_t> reads_base = b.reads_seen;
  stress_memory(b);
  b.lookups.gap = 0.1;
  b.results.ready_rate = 0.8;
  credits_follow(b, 0.5);
  auto credit_tick = b.env.tick;
  std::vector<uint64_t> last_lookups(tenants, 0);
  std::vector<uint64_t> last_reads(tenants, 0);
  unsigned samples = 0;
  b.env.tick = [&] {
    credit_tick();
    if (!b.apb.idle()) return;
    unsigned t = static_cast<unsigned>(b.env.range(0, tenants - 1));
    uint64_t results_before = b.scoreboard->statistics(t).lookups - b.scoreboard->pending(t);
    uint64_t reads_before = b.reads_seen[t] - reads_base[t];
    auto words = std::make_shared<std::array<uint32_t, 4>>();
    const uint16_t lookups_lo = swl::reg::stat(t, swl::reg::kStatLookups);
    const uint16_t reads_lo = swl::reg::stat(t, swl::reg::kStatReads);
    const uint16_t order[4] = {lookups_lo, reads_lo, static_cast<uint16_t>(lookups_lo + 4),
                               static_cast<uint16_t>(reads_lo + 4)};
    for (unsigned i = 0; i < 4; i++) {
      ApbOp op;
      op.address = order[i];
      op.expect_error = false;
      op.what = "statistics under traffic";
      op.done = [&, t, i, words, results_before, reads_before](bool, uint32_t data) {
        (*words)[i] = data;
        if (i < 3) return;
        samples++;
        uint64_t lookups = (static_cast<uint64_t>((*words)[2]) << 32) | (*words)[0];
        uint64_t reads = (static_cast<uint64_t>((*words)[3]) << 32) | (*words)[1];
        uint64_t accepted = b.scoreboard->statistics(t).lookups;
        uint64_t reads_now = b.reads_seen[t] - reads_base[t];
        b.checks.check((*words)[2] == 0 && (*words)[3] == 0, "tenant %u HI words 0x%x 0x%x under traffic", t,
                       (*words)[2], (*words)[3]);
        b.checks.check(lookups >= results_before && lookups <= accepted && lookups >= last_lookups[t],
                       "tenant %u lookups counter %llu: %llu results sent before, %llu accepted, %llu read last",
                       t, static_cast<unsigned long long>(lookups), static_cast<unsigned long long>(results_before),
                       static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(last_lookups[t]));
        b.checks.check(reads + 8 >= reads_before && reads <= reads_now && reads >= last_reads[t],
                       "tenant %u reads counter %llu: %llu ARs before, %llu after, %llu read last", t,
                       static_cast<unsigned long long>(reads), static_cast<unsigned long long>(reads_before),
                       static_cast<unsigned long long>(reads_now), static_cast<unsigned long long>(last_reads[t]));
        last_lookups[t] = lookups;
        last_reads[t] = reads;
      };
      b.apb.push(op);
    }
  };
  requests.clear();
  for (unsigned i = 0; i < 1500; i++) requests.push_back(random_request(b, routes, rng, 0.6));
  send_all(b, requests);
  finish_traffic(b);
  b.check_err_status();
  b.check_statistics();
  b.checks.check(samples >= 100, "only %u counter pairs read under traffic", samples);

  const uint64_t linked_fp = b.scoreboard->statistics(1).fp_reads;
  const uint64_t linked_reads = b.scoreboard->statistics(1).reads;

  // Reset in mid-traffic clears every counter
  credits_follow(b, 0.4);
  for (unsigned i = 0; i < 400; i++) b.send(random_request(b, routes, rng, 0.6));
  b.env.run(600);
  b.env.tick = nullptr;
  b.reset(4);
  b.config = swl::Config(b.build);
  expect_zero_statistics(b, "after a reset in mid-traffic");
  b.checks.note("%u counter pairs read under traffic", samples);
  b.checks.note("tenant 1 had %llu false-positive reads in %llu reads before the reset",
                static_cast<unsigned long long>(linked_fp), static_cast<unsigned long long>(linked_reads));
}

// Register map against the register model, and every PSLVERR case
void test_registers(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const swl::BuildParams& p = b.params;
  b.reset();
  b.use_config(swl::Config(b.build));
  swl::RegisterModel model(b.build);

  auto access = [&](bool write, uint16_t address, uint32_t data, unsigned strb, const std::string& what) {
    if (write) {
      swl::ApbResponse want = model.write(address, data, static_cast<uint8_t>(strb));
      std::string reason = want.slverr ? " (" + model.last_error() + ")" : "";
      b.write(address, data, want.slverr, what + reason, strb);
    } else {
      swl::ApbResponse want = model.read(address);
      b.read(address, want.slverr ? 0u : want.rdata, want.slverr, what);
    }
  };
  auto read_all = [&](const std::string& what) {
    std::vector<uint16_t> addresses = {swl::reg::kId, swl::reg::kCtrl, swl::reg::kStatus,
                                       swl::reg::kErrStatus, swl::reg::kIrqMask, swl::reg::kErrTenant,
                                       swl::reg::kUpdateWeight, swl::reg::kDrainBusy,
                                       swl::reg::kSharedInUse, swl::reg::kCheckStatus};
    for (unsigned row = 0; row < swl::kMatrixRows; row += 17) {
      addresses.push_back(swl::reg::matrix_lo(row));
      addresses.push_back(swl::reg::matrix_hi(row));
    }
    addresses.push_back(swl::reg::matrix_hi(swl::kMatrixRows - 1));
    for (unsigned t = 0; t < p.tenants; t++) {
      for (uint16_t offset = 0; offset <= swl::reg::kTenantStatus; offset += 4) {
        addresses.push_back(swl::reg::tenant(t, offset));
      }
      for (unsigned bank = 0; bank < 2; bank++) {
        for (unsigned f = 0; f < 2; f++) {
          for (uint16_t offset = 0; offset <= swl::reg::kDefault; offset += 4) {
            if (offset < swl::reg::kRegion && offset >= p.banks) continue;
            addresses.push_back(swl::reg::family(t, bank, f, offset));
          }
        }
        addresses.push_back(swl::reg::budget(t, bank));
      }
      for (unsigned counter = 0; counter < swl::kStatCount; counter++) {
        uint16_t offset = swl::stat_offset(static_cast<swl::Stat>(counter));
        addresses.push_back(swl::reg::stat(t, offset));
        addresses.push_back(swl::reg::stat(t, static_cast<uint16_t>(offset + 4)));
      }
    }
    for (uint16_t address : addresses) access(false, address, 0, 0, what);
  };

  // Reset values
  read_all("reset value");

  // Addresses the map does not list
  std::vector<uint16_t> unlisted = {0x0002, 0x0026, 0x0028, 0x03FC, 0x0848, 0x0FFC,
                                    swl::reg::tenant(0, 0x24), swl::reg::tenant(0, 0x3C),
                                    swl::reg::family(0, 0, 0, 0x3C), swl::reg::family(0, 1, 1, 0x7C),
                                    static_cast<uint16_t>(swl::reg::budget(0, 0) + 4),
                                    static_cast<uint16_t>(swl::reg::budget(0, 1) + 0xFC),
                                    swl::reg::stat(0, 0x2C), swl::reg::stat(1, 0x3C),
                                    static_cast<uint16_t>(swl::reg::stat(0, swl::reg::kStatLookups) + 2),
                                    0xC000, 0xFFFC};
  if (p.tenants < 16) {
    unlisted.push_back(swl::reg::tenant(p.tenants, 0));
    unlisted.push_back(swl::reg::budget(p.tenants, 0));
    unlisted.push_back(swl::reg::stat(p.tenants, swl::reg::kStatLookups));
    unlisted.push_back(swl::reg::stat(p.tenants, swl::reg::kStatClear));
    unlisted.push_back(swl::reg::family(0, 0, 0, 0x10));
    unlisted.push_back(swl::reg::family(0, 0, 1, 0x1C));
  }
  for (uint16_t address : unlisted) {
    b.checks.check(!model.mapped(address), "model maps 0x%04x", address);
    b.read(address, 0u, true, "unlisted address");
    b.write(address, 0xFFFFFFFF, true, "unlisted address");
  }

  // Writes to read-only registers
  const uint16_t read_only[] = {swl::reg::kId, swl::reg::kStatus, swl::reg::kErrTenant,
                                swl::reg::kDrainBusy, swl::reg::kSharedInUse, swl::reg::kCheckStatus,
                                swl::reg::tenant(0, swl::reg::kCharged),
                                swl::reg::tenant(p.tenants - 1, swl::reg::kTenantStatus),
                                swl::reg::stat(0, swl::reg::kStatLookups),
                                swl::reg::stat(p.tenants - 1, swl::reg::kStatCreditStalls + 4),
                                swl::reg::stat(1, swl::reg::kStatFpReads)};
  for (uint16_t address : read_only) access(true, address, 0xFFFFFFFF, 0xF, "read-only");

  // Statistics clear, with every strobe pattern
  for (unsigned t = 0; t < p.tenants; t++) {
    access(true, swl::reg::stat(t, swl::reg::kStatClear), t % 2 ? 1u : 0u, 0xF, "statistics clear");
  }
  access(true, swl::reg::stat(0, swl::reg::kStatClear), 1, 0x1, "partial PSTRB");

  // Partial strobes
  for (unsigned strb : {0x0u, 0x1u, 0x7u, 0xEu, 0x8u}) {
    access(true, swl::reg::kIrqMask, 0x3F, strb, "partial PSTRB");
    access(true, swl::reg::tenant(1, swl::reg::kWeight), 0x55, strb, "partial PSTRB");
    access(true, swl::reg::family(1, 1, 0, swl::reg::kSaltLo), 0x12345678, strb, "partial PSTRB");
    access(true, swl::reg::matrix_lo(3), 0xABCD, strb, "partial PSTRB");
  }
  read_all("after refused writes");

  // A legal configuration, written through the model as well
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  for (const swl::ApbWrite& write : swl::program_writes(config)) {
    access(true, write.address, write.data, 0xF, "programming");
  }
  read_all("programmed");

  // Matrix while enabled
  access(true, swl::reg::matrix_lo(0), 1, 0xF, "matrix while enabled");
  access(true, swl::reg::matrix_hi(136), 1, 0xF, "matrix while enabled");
  // Active bank of an enabled tenant, the shadow bank, bank changes and windows
  for (unsigned t = 0; t < p.tenants; t++) {
    const swl::TenantConfig& tc = model.config().tenant[t];
    unsigned active = tc.active_bank;
    access(true, swl::reg::family(t, active, 0, swl::reg::kSaltLo), 0x1234, 0xF, "active bank");
    access(true, swl::reg::budget(t, active), 1, 0xF, "active bank");
    access(true, swl::reg::family(t, active ^ 1, 1, swl::reg::kSaltHi), 0x77, 0xF, "shadow bank");
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 1 | ((active ^ 1) << 1), 0xF,
           "ACTIVE_BANK change while enabled");
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), (active ^ 1) << 1, 0xF,
           "ACTIVE_BANK change in a write that clears ENABLE");
    access(true, swl::reg::tenant(t, swl::reg::kWindowLo), 0, 0xF, "WINDOW_LO while enabled");
    access(true, swl::reg::tenant(t, swl::reg::kWindowHi), 0, 0xF, "WINDOW_HI while enabled");
    access(true, swl::reg::tenant(t, swl::reg::kWindowLog2), 20, 0xF, "WINDOW_LOG2 while enabled");
  }

  // Guarantee raises against C
  uint32_t sum = 0;
  for (unsigned t = 0; t < p.tenants; t++) sum += model.config().tenant[t].guarantee;
  uint32_t g3 = model.config().tenant[p.tenants - 1].guarantee;
  access(true, swl::reg::tenant(p.tenants - 1, swl::reg::kGuarantee), g3 + (p.contexts - sum) + 1, 0xF,
         "GUARANTEE raise past C");
  access(true, swl::reg::tenant(p.tenants - 1, swl::reg::kGuarantee), g3 + (p.contexts - sum), 0xF,
         "GUARANTEE raise to C");
  access(true, swl::reg::tenant(0, swl::reg::kGuarantee), model.config().tenant[0].guarantee + 1, 0xF,
         "GUARANTEE raise with the sum at C");
  access(true, swl::reg::tenant(0, swl::reg::kGuarantee), 0, 0xF, "GUARANTEE lowered");
  access(true, swl::reg::tenant(p.tenants - 1, swl::reg::kGuarantee), g3, 0xF, "GUARANTEE lowered");

  // Configuration checks at enable, one failing rule at a time, on tenant 1
  const unsigned t = 1;
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 0, 0xF, "disable tenant 1");
  const swl::Config good = model.config();
  const unsigned bank = good.tenant[t].active_bank;
  const swl::FamilyConfig& v4 = good.tenant[t].bank[bank].family[0];
  const unsigned window_log2 = good.tenant[t].window_log2;
  struct Breaker {
    const char* what;
    uint16_t address;
    uint32_t value;
  };
  auto lengths_word = [](const swl::FamilyConfig& fc, unsigned w) {
    uint32_t word = 0;
    for (unsigned s = 0; s < 4; s++) word |= uint32_t{fc.lengths[4 * w + s]} << (8 * s);
    return word;
  };
  const uint32_t lengths0 = lengths_word(v4, 0);
  const uint32_t region = v4.region_base | (v4.region_log2 << 16);
  std::vector<Breaker> breakers = {
      {"window log2 5", swl::reg::tenant(t, swl::reg::kWindowLog2), 5},
      {"window log2 41", swl::reg::tenant(t, swl::reg::kWindowLog2), 41},
      {"window base unaligned", swl::reg::tenant(t, swl::reg::kWindowLo),
       static_cast<uint32_t>(good.tenant[t].window_base) | 0x40},
      {"IPv4 length 33", swl::reg::family(t, bank, 0, swl::reg::kLengths),
       (lengths0 & 0xFFFFFF00u) | 33},
      {"lengths not decreasing", swl::reg::family(t, bank, 0, swl::reg::kLengths),
       (lengths0 & 0xFFFF0000u) | ((lengths0 & 0xFF) << 8) | (lengths0 >> 8 & 0xFF)},
      {"equal lengths", swl::reg::family(t, bank, 0, swl::reg::kLengths),
       (lengths0 & 0xFFFF00FFu) | ((lengths0 & 0xFF) << 8)},
      {"valid slot after an unused one", swl::reg::family(t, bank, 0, swl::reg::kLengths),
       (lengths0 & 0xFFFFFF00u) | 0xFF},
      {"IPv6 length 129", swl::reg::family(t, bank, 1, swl::reg::kLengths),
       (lengths_word(good.tenant[t].bank[bank].family[1], 0) & 0xFFFFFF00u) | 129},
      {"region larger than a bank", swl::reg::family(t, bank, 0, swl::reg::kRegion),
       (p.bank_words_log2 + 1) << 16},
      {"region base unaligned", swl::reg::family(t, bank, 0, swl::reg::kRegion),
       region | (v4.region_log2 ? (1u << (v4.region_log2 - 1)) : 0)},
      {"regions overlap", swl::reg::family(t, bank, 1, swl::reg::kRegion), region},
      {"table log2 35", swl::reg::family(t, bank, 0, swl::reg::kTableLog2), 35},
      {"table base unaligned", swl::reg::family(t, bank, 0, swl::reg::kTableLo),
       static_cast<uint32_t>(v4.table_base) | 0x40},
      {"table outside the window", swl::reg::family(t, bank, 0, swl::reg::kTableLog2), window_log2 - 5},
      {"table in another window", swl::reg::family(t, bank, 0, swl::reg::kTableHi),
       static_cast<uint32_t>(v4.table_base >> 32) ^ 0x4},
      {"budget 0", swl::reg::budget(t, bank), 0},
      {"budget above B_MAX", swl::reg::budget(t, bank), p.budget_max + 1},
  };
  if (p.bank_words_log2 < 12) {
    breakers.push_back({"region past the bank end", swl::reg::family(t, bank, 0, swl::reg::kRegion),
                        (4096u - (1u << v4.region_log2)) | (v4.region_log2 << 16)});
  }
  for (const Breaker& breaker : breakers) {
    uint32_t old_value = 0;
    swl::config_register(model.config(), breaker.address, old_value);
    access(true, breaker.address, breaker.value, 0xF, std::string("break: ") + breaker.what);
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 1 | (bank << 1), 0xF,
           std::string("ENABLE with ") + breaker.what);
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), bank << 1, 0xF, "disable again");
    access(true, breaker.address, old_value, 0xF, std::string("mend: ") + breaker.what);
  }
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 1 | ((bank ^ 1) << 1), 0xF,
         "ENABLE with a bank change");
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 1 | (bank << 1), 0xF, "ENABLE passes");
  read_all("after the configuration checks");

  // Matrix while disabled and idle
  access(true, swl::reg::kCtrl, 0, 0xF, "engine off");
  access(true, swl::reg::matrix_lo(5), 0xDEADBEEF, 0xF, "matrix while idle");
  access(true, swl::reg::matrix_hi(136), 0xFEEDF00D, 0xF, "matrix while idle");

  // Random accesses
  for (unsigned i = 0; i < 2000; i++) {
    uint16_t address;
    switch (rng() % 5) {
      case 0: address = static_cast<uint16_t>(rng() % 0x40) & ~3u; break;
      case 1: address = swl::reg::tenant(rng() % 16, (rng() % 16) * 4); break;
      case 2: address = swl::reg::family(rng() % 16, rng() % 2, rng() % 2, (rng() % 32) * 4); break;
      case 3: address = swl::reg::stat(rng() % 16, (rng() % 16) * 4); break;
      default: address = static_cast<uint16_t>(0x400 + (rng() % 0x120) * 4); break;
    }
    if (address == swl::reg::kErrStatus) continue;
    bool write = rng() % 2;
    unsigned strb = rng() % 8 == 0 ? rng() % 16 : 0xF;
    uint32_t data = static_cast<uint32_t>(rng());
    if (rng() % 2) data &= 0xFF;
    access(write, address, data, write ? strb : 0, "random access");
  }
  read_all("after random accesses");

  // Bank writes while the bank is in use; matrix writes while busy
  b.reset();
  swl::Config traffic_config = swl::random_config(b.build, rng(), default_options());
  b.use_config(traffic_config);
  RouteSet routes = add_routes(b, 8, rng);
  b.program();
  zero_latency_memory(b);
  const unsigned busy = 2 % p.tenants;
  const unsigned busy_bank = b.config.tenant[busy].active_bank;
  for (unsigned i = 0; i < 6; i++) b.send(b.request(busy, i % 2, swl::random_key(i % 2, rng)));
  b.env.wait_until([&b] { return b.lookups.idle(); }, 2000, "lookups without credits");
  b.quiet(200);
  b.read(swl::reg::tenant(busy, swl::reg::kTenantStatus), 1u << busy_bank, false,
         "TENANT_STATUS with lookups held");
  set_tenant_enable(b, busy, false);
  b.write(swl::reg::budget(busy, busy_bank), 3, true, "bank in use");
  b.write(swl::reg::family(busy, busy_bank, 0, swl::reg::kSaltLo), 5, true, "bank in use");
  b.write(swl::reg::budget(busy, busy_bank ^ 1), 3, false, "bank not in use");
  const uint32_t window_lo = static_cast<uint32_t>(b.config.tenant[busy].window_base) & ~63u;
  b.write(swl::reg::tenant(busy, swl::reg::kWindowLo), window_lo, true, "WINDOW_LO with a bank in use");
  b.write(swl::reg::tenant(busy, swl::reg::kWindowLog2), b.config.tenant[busy].window_log2, true,
          "WINDOW_LOG2 with a bank in use");
  b.config.tenant[busy].bank[busy_bank ^ 1].budget = 3;
  b.config.enable = false;
  b.write(swl::reg::kCtrl, 0, false, "engine off");
  b.write(swl::reg::matrix_lo(7), 0x1111, true, "matrix while not idle");
  b.read(swl::reg::kStatus, 0u, false, "STATUS busy and disabled");
  b.credits.grant(busy, 6);
  b.drain(20000);
  b.read(swl::reg::kStatus, 1u, false, "STATUS idle and disabled");
  b.read(swl::reg::tenant(busy, swl::reg::kTenantStatus), 0u, false, "TENANT_STATUS when idle");
  b.write(swl::reg::budget(busy, busy_bank), 3, false, "bank after its lookups left");
  b.write(swl::reg::tenant(busy, swl::reg::kWindowLo), window_lo, false, "WINDOW_LO when idle");
  b.write(swl::reg::matrix_lo(7), 0x1111, false, "matrix while idle");
  b.write(swl::reg::matrix_lo(7), static_cast<uint32_t>(b.config.matrix[7]), false, "matrix restored");
  b.write(swl::reg::budget(busy, busy_bank), b.config.tenant[busy].bank[busy_bank].budget, false,
          "budget restored");
}

// Regions of half the usual size with a gap after each, windows with a gap
// after each, and tenant 2 on bank 1, so every region and window has free
// neighbours on both sides
swl::Config isolation_config(Bench& b, uint64_t seed) {
  swl::Config config = swl::random_config(b.build, seed, default_options());
  const unsigned log2 = config.tenant[0].bank[0].family[0].region_log2 - 1;
  for (unsigned t = 0; t < b.tenants(); t++) {
    swl::TenantConfig& tc = config.tenant[t];
    tc.window_base = static_cast<uint64_t>(2 * t + 1) << 32;
    for (unsigned bank = 0; bank < 2; bank++) {
      for (unsigned f = 0; f < 2; f++) {
        swl::FamilyConfig& fc = tc.bank[bank].family[f];
        fc.region_log2 = log2;
        fc.region_base = (4 * t + 2 * f) << log2;
        fc.table_base = tc.window_base + (static_cast<uint64_t>(f) << (fc.table_log2 + 6));
      }
    }
  }
  config.tenant[2].active_bank = 1;
  return config;
}

// Enabling writes of tenant 1 against the regions and windows of the other
// tenants and against its own tables, each refused case read back from
// CHECK_STATUS and each made disjoint and accepted
void test_isolation_enable(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  b.reset();
  b.use_config(swl::Config(b.build));
  swl::RegisterModel model(b.build);
  unsigned refusals = 0;
  unsigned acceptances = 0;

  auto access = [&](bool write, uint16_t address, uint32_t data, const std::string& what) {
    if (write) {
      swl::ApbResponse want = model.write(address, data);
      std::string reason = want.slverr ? " (" + model.last_error() + ")" : "";
      b.write(address, data, want.slverr, what + reason);
    } else {
      swl::ApbResponse want = model.read(address);
      b.read(address, want.slverr ? 0u : want.rdata, want.slverr, what);
    }
  };
  auto check_status = [&](const std::string& what) {
    const uint32_t want = model.check_status();
    const uint32_t got = b.read(swl::reg::kCheckStatus, {}, false, "CHECK_STATUS");
    b.checks.check(got == want, "CHECK_STATUS after %s: %s, expected %s", what.c_str(),
                   swl::check_status_string(got).c_str(), swl::check_status_string(want).c_str());
  };

  // Enable the tenant with its bank; the model must agree with the intent
  auto try_enable = [&](unsigned tenant, bool accept, const std::string& what) {
    const unsigned bank = model.config().tenant[tenant].active_bank;
    const uint16_t ctrl = swl::reg::tenant(tenant, swl::reg::kTenantCtrl);
    access(true, ctrl, 1 | (bank << 1), "ENABLE, " + what);
    const bool enabled = model.config().tenant[tenant].enable;
    b.checks.check(enabled == accept, "model %s ENABLE of tenant %u with %s", enabled ? "accepts" : "refuses",
                   tenant, what.c_str());
    if (enabled) {
      acceptances++;
      access(true, ctrl, bank << 1, "disable again");
    } else {
      refusals++;
      check_status(what);
    }
  };
  auto field = [&](uint16_t address) {
    uint32_t value = 0;
    swl::config_register(model.config(), address, value);
    return value;
  };

  swl::Config config = isolation_config(b, rng());
  for (const swl::ApbWrite& write : swl::program_writes(config)) access(true, write.address, write.data, "programming");
  check_status("programming");

  const unsigned t = 1;
  std::vector<unsigned> others = {0, 2};
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 0, "disable tenant 1");

  // Filter regions: a single word on the first or the last word of another
  // tenant's claimed region, either family against either family, in both
  // banks of tenant 1; the free words just outside are accepted
  for (unsigned bank = 0; bank < 2; bank++) {
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), bank << 1, "ACTIVE_BANK");
    for (unsigned f = 0; f < 2; f++) {
      const uint16_t address = swl::reg::family(t, bank, f, swl::reg::kRegion);
      const uint32_t own = field(address);
      for (unsigned u : others) {
        const swl::TenantConfig& uc = model.config().tenant[u];
        for (unsigned g = 0; g < 2; g++) {
          const swl::FamilyConfig& fc = uc.bank[uc.active_bank].family[g];
          const uint32_t first = fc.region_base;
          const uint32_t last = first + (1u << fc.region_log2) - 1;
          char what[120];
          auto place = [&](uint32_t word, bool accept, const char* where) {
            std::snprintf(what, sizeof what, "bank %u %s region on %s of tenant %u's %s region", bank,
                          f ? "IPv6" : "IPv4", where, u, g ? "IPv6" : "IPv4");
            access(true, address, word, what);
            try_enable(t, accept, what);
          };
          place(first, false, "the first word");
          place(last, false, "the last word");
          place(last + 1, true, "the word after the last");
          if (first > 0) place(first - 1, true, "the word before the first");
        }
      }

      // A region over tenant 0's regions and its own
      access(true, address, (config.tenant[0].bank[0].family[0].region_log2 + 3) << 16, "region from word 0");
      try_enable(t, false, "a region over tenant 0's regions and its own");
      access(true, address, own, "region restored");
    }
  }
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 0, "ACTIVE_BANK 0");

  // Tables of the two families of one bank: first and last bucket, then apart
  for (unsigned bank = 0; bank < 2; bank++) {
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), bank << 1, "ACTIVE_BANK");
    const swl::FamilyConfig& v4 = model.config().tenant[t].bank[bank].family[0];
    const uint64_t v4_end = v4.table_base + (uint64_t{64} << v4.table_log2);
    const uint16_t v6_lo = swl::reg::family(t, bank, 1, swl::reg::kTableLo);
    const uint16_t v6_log2 = swl::reg::family(t, bank, 1, swl::reg::kTableLog2);
    const uint32_t old_lo = field(v6_lo);
    const uint32_t old_log2 = field(v6_log2);
    access(true, v6_log2, 0, "one-bucket IPv6 table");
    const std::pair<uint64_t, bool> places[] = {{v4.table_base, false}, {v4_end - 64, false}, {v4_end, true}};
    for (const auto& [base, accept] : places) {
      access(true, v6_lo, static_cast<uint32_t>(base), "IPv6 table base");
      try_enable(t, accept, "the IPv6 table " + std::to_string(base - v4.table_base) +
                                " bytes past the IPv4 table base, bank " + std::to_string(bank));
    }

    // Regions of the two families: the IPv6 region on the IPv4 region's last
    // word, then on the free word after it
    const uint16_t v6_region = swl::reg::family(t, bank, 1, swl::reg::kRegion);
    const uint32_t old_region = field(v6_region);
    const uint32_t v4_last = v4.region_base + (1u << v4.region_log2) - 1;
    access(true, v6_region, v4_last, "IPv6 region on the last IPv4 word");
    try_enable(t, false, "the IPv6 region on the last IPv4 word");
    access(true, v6_region, v4_last + 1, "IPv6 region after the IPv4 region");
    try_enable(t, true, "the IPv6 region after the IPv4 region");

    // Several failures at once: a table overlap and another tenant's region
    access(true, v6_lo, static_cast<uint32_t>(v4.table_base), "IPv6 table on the IPv4 table");
    access(true, v6_region, config.tenant[0].bank[0].family[1].region_base, "IPv6 region on tenant 0's");
    try_enable(t, false, "a table overlap and tenant 0's region");
    access(true, v6_region, old_region, "region restored");
    access(true, v6_lo, old_lo, "table restored");
    access(true, v6_log2, old_log2, "table restored");
  }
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 0, "ACTIVE_BANK 0");

  // Memory windows: tenant 1 keeps only a one-bucket IPv4 table, so its
  // window can be one bucket on the first or the last bucket of another
  // tenant's window, or on the free bucket next to it
  {
    const uint16_t v6_lengths = swl::reg::family(t, 0, 1, swl::reg::kLengths);
    std::vector<uint32_t> old_lengths;
    for (unsigned w = 0; w < b.params.banks / 4; w++) {
      old_lengths.push_back(field(static_cast<uint16_t>(v6_lengths + 4 * w)));
      access(true, static_cast<uint16_t>(v6_lengths + 4 * w), 0xFFFFFFFF, "no IPv6 slot");
    }
    const uint16_t window[] = {swl::reg::tenant(t, swl::reg::kWindowLo), swl::reg::tenant(t, swl::reg::kWindowHi),
                               swl::reg::tenant(t, swl::reg::kWindowLog2)};
    const uint16_t table[] = {swl::reg::family(t, 0, 0, swl::reg::kTableLo),
                              swl::reg::family(t, 0, 0, swl::reg::kTableHi),
                              swl::reg::family(t, 0, 0, swl::reg::kTableLog2)};
    uint32_t old_window[3];
    uint32_t old_table[3];
    for (unsigned i = 0; i < 3; i++) {
      old_window[i] = field(window[i]);
      old_table[i] = field(table[i]);
    }
    auto place = [&](uint64_t base, bool accept, const std::string& what) {
      access(true, window[0], static_cast<uint32_t>(base), "WINDOW_LO");
      access(true, window[1], static_cast<uint32_t>(base >> 32), "WINDOW_HI");
      access(true, window[2], 6, "WINDOW_LOG2");
      access(true, table[0], static_cast<uint32_t>(base), "TABLE_LO");
      access(true, table[1], static_cast<uint32_t>(base >> 32), "TABLE_HI");
      access(true, table[2], 0, "TABLE_LOG2");
      try_enable(t, accept, what);
    };
    const unsigned last_tenant = b.tenants() - 1;
    for (unsigned u : {0u, 2u, last_tenant}) {
      const swl::TenantConfig& uc = model.config().tenant[u];
      const uint64_t first = uc.window_base;
      const uint64_t end = first + (uint64_t{1} << uc.window_log2);
      const std::string name = "tenant " + std::to_string(u) + "'s window";
      place(first, false, "a window on the first bucket of " + name);
      place(end - 64, false, "a window on the last bucket of " + name);
      place(first - 64, true, "a window on the bucket before " + name);
      place(end, true, "a window on the bucket after " + name);
    }

    // A disabled tenant holds no window, and enabling it is then refused
    // against tenant 1
    access(true, swl::reg::tenant(last_tenant, swl::reg::kTenantCtrl), 0, "disable the last tenant");
    const uint64_t shared = model.config().tenant[last_tenant].window_base;
    place(shared, true, "a window on the first bucket of a disabled tenant's window");
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 1, "tenant 1 enabled on it");
    try_enable(last_tenant, false, "its window held by tenant 1");
    access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 0, "disable tenant 1");
    try_enable(last_tenant, true, "tenant 1 disabled again");
    access(true, swl::reg::tenant(last_tenant, swl::reg::kTenantCtrl), 1, "last tenant enabled");

    for (unsigned i = 0; i < 3; i++) {
      access(true, window[i], old_window[i], "window restored");
      access(true, table[i], old_table[i], "table restored");
    }
    for (unsigned w = 0; w < old_lengths.size(); w++) {
      access(true, static_cast<uint16_t>(v6_lengths + 4 * w), old_lengths[w], "lengths restored");
    }
  }
  // The region of a family without slots does not count: the last tenant
  // drops its IPv6 slots and moves that region onto tenant 1's IPv4 region
  {
    const unsigned last = b.tenants() - 1;
    const uint16_t ctrl = swl::reg::tenant(last, swl::reg::kTenantCtrl);
    const uint16_t lengths = swl::reg::family(last, 0, 1, swl::reg::kLengths);
    const uint16_t region = swl::reg::family(last, 0, 1, swl::reg::kRegion);
    std::vector<uint32_t> old_lengths;
    access(true, ctrl, 0, "disable the last tenant");
    for (unsigned w = 0; w < b.params.banks / 4; w++) {
      old_lengths.push_back(field(static_cast<uint16_t>(lengths + 4 * w)));
      access(true, static_cast<uint16_t>(lengths + 4 * w), 0xFFFFFFFF, "no IPv6 slot");
    }
    const uint32_t old_region = field(region);
    access(true, region, field(swl::reg::family(t, 0, 0, swl::reg::kRegion)), "IPv6 region on tenant 1's IPv4 region");
    access(true, ctrl, 1, "last tenant enabled without IPv6 slots");
    try_enable(t, true, "its IPv4 region under a region of a family without slots");
    access(true, ctrl, 0, "disable the last tenant");
    access(true, region, old_region, "region restored");
    for (unsigned w = 0; w < old_lengths.size(); w++) {
      access(true, static_cast<uint16_t>(lengths + 4 * w), old_lengths[w], "lengths restored");
    }
    access(true, ctrl, 1, "last tenant enabled");
  }

  try_enable(t, true, "its own configuration");
  access(true, swl::reg::tenant(t, swl::reg::kTenantCtrl), 1, "tenant 1 enabled");
  check_status("the last refusal");
  b.checks.note("%u enabling writes refused and %u accepted, PREADY of an enabling write at most in access cycle %u",
                refusals, acceptances, b.apb.longest_enable_wait);
}

// Random regions, tables, windows, slots and enables of every tenant in a
// small address space, so that overlaps of every kind are common, each
// enabling write and every CHECK_STATUS checked against the model
void test_isolation_random(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const swl::BuildParams& p = b.params;
  b.reset();
  b.use_config(swl::Config(b.build));
  swl::RegisterModel model(b.build);
  unsigned enables = 0;
  unsigned refusals = 0;
  std::map<uint32_t, unsigned> bits_seen;

  auto access = [&](bool write, uint16_t address, uint32_t data, const std::string& what) {
    if (write) {
      swl::ApbResponse want = model.write(address, data);
      std::string reason = want.slverr ? " (" + model.last_error() + ")" : "";
      b.write(address, data, want.slverr, what + reason);
    } else {
      swl::ApbResponse want = model.read(address);
      b.read(address, want.slverr ? 0u : want.rdata, want.slverr, what);
    }
  };
  auto pick = [&](unsigned low, unsigned high) { return low + static_cast<unsigned>(rng() % (high - low + 1)); };

  // A legal start with every tenant enabled
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  for (const swl::ApbWrite& write : swl::program_writes(config)) access(true, write.address, write.data, "programming");

  // The floor of isolation refusals below is a property of the stimulus,
  // which the register model alone decides, and 3,000 steps over the small
  // build's four tenants miss it on some seeds. The steps therefore go on,
  // up to twice their number, until both floors are reached.
  const unsigned steps = b.build == swl::Build::Large ? 4000 : 3000;
  const unsigned refusal_floor = 20;
  unsigned tenant_window = 0;
  unsigned tenant_region = 0;
  unsigned steps_made = 0;
  auto short_of_floor = [&] { return tenant_window < refusal_floor || tenant_region < refusal_floor; };
  for (unsigned i = 0; i < steps || (i < 2 * steps && short_of_floor()); i++) {
    steps_made++;
    const unsigned tenant = static_cast<unsigned>(rng() % p.tenants);
    const swl::TenantConfig& tc = model.config().tenant[tenant];
    const unsigned bank = rng() % 4 ? tc.active_bank : tc.active_bank ^ 1;
    const unsigned family = rng() % 2;
    const uint16_t ctrl = swl::reg::tenant(tenant, swl::reg::kTenantCtrl);
    const unsigned action = static_cast<unsigned>(rng() % 100);
    if (action < 30) {
      // Region in the first 512 words, mostly aligned
      const unsigned log2 = rng() % 16 ? pick(2, 6) : pick(0, 15);
      uint32_t base = static_cast<uint32_t>(rng() % 512);
      if (rng() % 8) base &= ~((1u << log2) - 1);
      access(true, swl::reg::family(tenant, bank, family, swl::reg::kRegion), base | (log2 << 16), "region");
    } else if (action < 45) {
      // Window of 1 to 16 MiB in the first 512 MiB, mostly aligned, with
      // the tables of both banks moved inside it
      const unsigned log2 = rng() % 16 ? pick(20, 24) : pick(0, 63);
      uint64_t base = static_cast<uint64_t>(rng() % 512) << 20;
      if (rng() % 8 && log2 < 40) base &= ~((uint64_t{1} << log2) - 1);
      access(true, swl::reg::tenant(tenant, swl::reg::kWindowLo), static_cast<uint32_t>(base), "WINDOW_LO");
      access(true, swl::reg::tenant(tenant, swl::reg::kWindowHi), static_cast<uint32_t>(base >> 32), "WINDOW_HI");
      access(true, swl::reg::tenant(tenant, swl::reg::kWindowLog2), log2, "WINDOW_LOG2");
      for (unsigned each = 0; each < 2; each++) {
        for (unsigned f = 0; f < 2; f++) {
          const uint64_t table = base + (f ? uint64_t{1} << 19 : 0) + (rng() % 8 ? 0 : 64 * pick(1, 4));
          access(true, swl::reg::family(tenant, each, f, swl::reg::kTableLo), static_cast<uint32_t>(table), "TABLE_LO");
          access(true, swl::reg::family(tenant, each, f, swl::reg::kTableHi), static_cast<uint32_t>(table >> 32),
                 "TABLE_HI");
          access(true, swl::reg::family(tenant, each, f, swl::reg::kTableLog2), rng() % 8 ? pick(0, 12) : pick(13, 40),
                 "TABLE_LOG2");
        }
      }
    } else if (action < 50) {
      // A family with three slots or none
      const uint32_t word = rng() % 3 ? (family ? 0xFF304050u : 0xFF101820u) : 0xFFFFFFFFu;
      for (unsigned w = 0; w < p.banks / 4; w++) {
        access(true, static_cast<uint16_t>(swl::reg::family(tenant, bank, family, swl::reg::kLengths) + 4 * w),
               w ? 0xFFFFFFFFu : word, "LENGTHS");
      }
    } else if (action < 65) {
      access(true, ctrl, tc.active_bank << 1, "TENANT_CTRL without ENABLE");
    } else if (action < 70) {
      access(true, ctrl, (tc.active_bank ^ 1) << 1, "ACTIVE_BANK");
    } else {
      if (!tc.enable) {
        enables++;
        access(true, ctrl, 1 | (tc.active_bank << 1), "ENABLE");
        if (!model.config().tenant[tenant].enable) {
          refusals++;
          const uint32_t bits = model.check_status() & 0x3FF;
          bits_seen[bits]++;
          if (bits & swl::kCheckTenantWindow) tenant_window++;
          if (bits & swl::kCheckTenantRegion) tenant_region++;
        }
      }
      access(false, swl::reg::kCheckStatus, 0, "CHECK_STATUS");
    }
  }

  for (const auto& [bits, count] : bits_seen) {
    b.checks.note("%4u refusals with %s", count, swl::check_status_string(bits).c_str());
  }
  // At least 20 of each, as the test plan states
  b.checks.check(tenant_window >= refusal_floor && tenant_region >= refusal_floor,
                 "too few isolation refusals in %u steps: %u window, %u region", steps_made, tenant_window,
                 tenant_region);
  b.checks.note("%u steps, %u enabling writes, %u refused, %zu combinations of check bits, %u with TENANT_WINDOW, "
                "%u with TENANT_REGION, PREADY at most in access cycle %u",
                steps_made, enables, refusals, bits_seen.size(), tenant_window, tenant_region,
                b.apb.longest_enable_wait);
}

// CHECK_STATUS of refused enabling writes of tenant 1 with several rules
// failing at once, configuration and isolation bits together, and
// misaligned window bases, against which the tables are placed with the
// base's bits below the window size cleared. A family without slots is not
// judged, and an accepted write leaves CHECK_STATUS as it was.
void test_check_status_bits(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const swl::BuildParams& p = b.params;
  b.reset();
  b.use_config(swl::Config(b.build));
  swl::RegisterModel model(b.build);
  auto write = [&](uint16_t address, uint32_t data, const std::string& what) {
    swl::ApbResponse want = model.write(address, data);
    std::string reason = want.slverr ? " (" + model.last_error() + ")" : "";
    b.write(address, data, want.slverr, what + reason);
  };
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  for (const swl::ApbWrite& programming : swl::program_writes(config)) {
    write(programming.address, programming.data, "programming");
  }

  const unsigned t = 1;
  const unsigned window_owner = p.tenants - 1;
  const unsigned region_owner = 2;
  const unsigned bank = model.config().tenant[t].active_bank;
  const uint16_t ctrl = swl::reg::tenant(t, swl::reg::kTenantCtrl);
  write(ctrl, bank << 1, "disable tenant 1");
  const swl::Config good = model.config();
  const swl::TenantConfig& tc = good.tenant[t];
  const swl::FamilyConfig& v4 = tc.bank[bank].family[0];
  const swl::FamilyConfig& v6 = tc.bank[bank].family[1];
  b.checks.check(tc.window_log2 == 32 && v4.table_base == tc.window_base && v6.table_base < tc.window_base + 8192,
                 "tenant 1's window and tables as random_config lays them out");

  struct Change {
    uint16_t address;
    uint32_t value;
  };
  uint32_t status = b.read(swl::reg::kCheckStatus, 0u, false, "CHECK_STATUS after programming");
  auto attempt = [&](const std::vector<Change>& changes, std::optional<uint32_t> refusal, const std::string& what) {
    std::vector<Change> saved;
    for (const Change& change : changes) {
      uint32_t old_value = 0;
      swl::config_register(model.config(), change.address, old_value);
      saved.push_back({change.address, old_value});
      write(change.address, change.value, what);
    }
    const uint32_t enable = 1 | (bank << 1);
    b.write(ctrl, enable, refusal.has_value(), "ENABLE with " + what);
    model.write(ctrl, enable);
    if (refusal) status = *refusal | (t << swl::kCheckTenantShift);
    b.checks.check(model.check_status() == status, "register model CHECK_STATUS %s after %s, expected %s",
                   swl::check_status_string(model.check_status()).c_str(), what.c_str(),
                   swl::check_status_string(status).c_str());
    const uint32_t got = b.read(swl::reg::kCheckStatus, {}, false, "CHECK_STATUS");
    b.checks.check(got == status, "CHECK_STATUS %s after %s, expected %s", swl::check_status_string(got).c_str(),
                   what.c_str(), swl::check_status_string(status).c_str());
    if (model.config().tenant[t].enable) write(ctrl, bank << 1, "disable again");
    for (auto it = saved.rbegin(); it != saved.rend(); ++it) write(it->address, it->value, "mend " + what);
  };

  const uint16_t window_lo = swl::reg::tenant(t, swl::reg::kWindowLo);
  const uint16_t window_hi = swl::reg::tenant(t, swl::reg::kWindowHi);
  const uint16_t window_log2 = swl::reg::tenant(t, swl::reg::kWindowLog2);
  const uint16_t v4_table_lo = swl::reg::family(t, bank, 0, swl::reg::kTableLo);
  const uint16_t v4_table_log2 = swl::reg::family(t, bank, 0, swl::reg::kTableLog2);
  const uint32_t base_lo = static_cast<uint32_t>(tc.window_base);
  const uint32_t past_1m = static_cast<uint32_t>(tc.window_base + (1u << 20));

  // Misaligned window bases
  attempt({{window_log2, 20}, {window_lo, base_lo | 0x40}}, swl::kCheckWindow,
          "a 1 MiB window based one bucket above its alignment, the IPv4 table below that base");
  attempt({{window_log2, 20}, {v4_table_lo, past_1m}, {v4_table_log2, 0}}, swl::kCheckTable,
          "an aligned 1 MiB window and an IPv4 table of one bucket just past it");
  attempt({{window_log2, 20}, {window_lo, base_lo | 0x40}, {v4_table_lo, past_1m}, {v4_table_log2, 0}},
          swl::kCheckWindow | swl::kCheckTable,
          "the misaligned 1 MiB window and an IPv4 table of one bucket in its last 64 bytes");
  // The overlap of windows takes the base as written, so this one reaches
  // 64 bytes into tenant 2's window
  attempt({{window_lo, base_lo | 0x40}}, swl::kCheckWindow | swl::kCheckTenantWindow | (2u << swl::kCheckOtherShift),
          "its 4 GiB window based one bucket above its alignment");

  // Every configuration rule at once
  uint32_t lengths = 0;
  swl::config_register(model.config(), swl::reg::family(t, bank, 0, swl::reg::kLengths), lengths);
  const uint32_t swapped = (lengths & 0xFFFF0000u) | ((lengths & 0xFF) << 8) | ((lengths >> 8) & 0xFF);
  attempt({{window_log2, 5},
           {swl::reg::family(t, bank, 0, swl::reg::kLengths), swapped},
           {swl::reg::family(t, bank, 1, swl::reg::kRegion), (v4.region_base + 1) | (v4.region_log2 << 16)},
           {swl::reg::budget(t, bank), 0}},
          swl::kCheckWindow | swl::kCheckLengths | swl::kCheckRegion | swl::kCheckTable | swl::kCheckFamilyOverlap |
              swl::kCheckBudget,
          "a 32-byte window, lengths out of order, an IPv6 region misaligned on the IPv4 one and budget 0");

  // Isolation bits beside a table bit, and the lowest other tenant
  const swl::TenantConfig& owner = good.tenant[window_owner];
  attempt({{window_hi, static_cast<uint32_t>(owner.window_base >> 32)},
           {swl::reg::family(t, bank, 0, swl::reg::kRegion),
            good.tenant[region_owner].bank[good.tenant[region_owner].active_bank].family[0].region_base |
                (v4.region_log2 << 16)}},
          swl::kCheckTable | swl::kCheckTenantRegion | swl::kCheckTenantWindow |
              (region_owner << swl::kCheckOtherShift),
          "the window of the last tenant and the IPv4 region of tenant 2");
  const swl::TenantConfig& low_owner = good.tenant[region_owner];
  attempt({{window_hi, static_cast<uint32_t>(low_owner.window_base >> 32)},
           {swl::reg::family(t, bank, 0, swl::reg::kRegion),
            good.tenant[window_owner].bank[good.tenant[window_owner].active_bank].family[0].region_base |
                (v4.region_log2 << 16)}},
          swl::kCheckTable | swl::kCheckTenantRegion | swl::kCheckTenantWindow |
              (region_owner << swl::kCheckOtherShift),
          "the window of tenant 2 and the IPv4 region of the last tenant");

  // A family without slots is not judged, and the accepted write leaves
  // CHECK_STATUS alone
  std::vector<Change> no_slots;
  for (unsigned w = 0; w < p.banks / 4; w++) {
    no_slots.push_back({static_cast<uint16_t>(swl::reg::family(t, bank, 1, swl::reg::kLengths) + 4 * w), 0xFFFFFFFFu});
  }
  no_slots.push_back({swl::reg::family(t, bank, 1, swl::reg::kRegion), 15u << 16});
  no_slots.push_back({swl::reg::family(t, bank, 1, swl::reg::kTableLog2), 40});
  no_slots.push_back({swl::reg::family(t, bank, 1, swl::reg::kTableLo), 0x1040});
  attempt(no_slots, std::nullopt, "no IPv6 slot and an IPv6 region and table that break every rule");

  write(ctrl, 1 | (bank << 1), "ENABLE with the good configuration");
  b.read(swl::reg::kCheckStatus, status, false, "CHECK_STATUS after an accepted enabling write");
  b.read(ctrl, 1 | (bank << 1), false, "TENANT_CTRL enabled");
}

// Performance measurements

// Running maximum and mean of a per-cycle count
struct Occupancy {
  uint64_t samples = 0;
  uint64_t sum = 0;
  uint64_t peak = 0;

  void add(uint64_t value) {
    samples++;
    sum += value;
    peak = std::max(peak, value);
  }
  double mean() const { return samples ? static_cast<double>(sum) / static_cast<double>(samples) : 0.0; }
};

// Keeps chosen tenants backlogged at 200 to 400 cycles of memory latency and
// counts lookups, reads and results inside a measurement window
class Backlog : public BacklogSource {
 public:
  struct Counts {
    uint64_t lookups = 0;
    uint64_t predicted_reads = 0;
    uint64_t miss_reads = 0;
    uint64_t overflow_reads = 0;
    uint64_t reads = 0;
    uint64_t results = 0;
    uint64_t read_cycles = 0;
    uint64_t lookup_cycles = 0;
  };

  // Weights of zero act as one; heavy names a tenant with at least four
  // times the false positives and every bucket linked to an overflow bucket.
  // shape may change the configuration before it is programmed.
  Backlog(Bench& b, std::vector<uint32_t> weights, int heavy = -1, int light = -1,
          const std::function<void(swl::Config&)>& shape = nullptr);

  LookupRequest next_request(unsigned tenant) override;
  bool finish();

  uint64_t total(uint64_t Counts::*field, bool backlogged_only = true) const;
  void note_occupancy(const char* name) const;

  RouteSet routes;
  std::vector<std::vector<LookupRequest>> false_keys;
  std::vector<double> false_share;
  std::vector<Counts> counts;
  // Reads between AR and their last R beat, and reads whose data is due but
  // waits for the R channel, sampled every cycle of the window
  Occupancy reads_outstanding;
  Occupancy r_queue;

 private:
  void count_lookup(unsigned tenant, const LookupRecord& record) override;
  void count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) override;
  void count_read(const ArRecord& record, int tenant) override;
  void count_last_beat(unsigned id, uint64_t cycle) override;
  void sample() override;

  std::map<unsigned, std::pair<int, uint64_t>> open_reads_;
};

Backlog::Backlog(Bench& bench, std::vector<uint32_t> weights_in, int heavy, int light,
                 const std::function<void(swl::Config&)>& shape)
    : BacklogSource(bench, std::move(weights_in), light) {
  const unsigned tenants = b.tenants();
  counts.assign(tenants, Counts{});
  false_share.assign(tenants, 0.05);
  false_keys.resize(tenants);

  swl::RandomConfigOptions options = default_options();
  options.table_log2 = 10;
  options.budget = b.params.budget_max;
  swl::Config config = swl::random_config(b.build, rng(), options);

  // Each tenant holds the contexts its share of reads needs and no more
  share_contexts(config);
  if (shape) shape(config);
  start(b, config);

  // Routes, then keys that are candidates at every length of their family
  routes = add_routes(b, 64, rng);
  for (unsigned t = 0; t < tenants; t++) {
    unsigned per_family = static_cast<int>(t) == heavy ? 16 : 4;
    for (unsigned f = 0; f < 2; f++) {
      for (unsigned i = 0; i < per_family; i++) {
        Key key = swl::random_key(f, rng);
        b.tables->inject_all_false_positives(t, f, key);
        false_keys[t].push_back(b.request(t, f, key));
      }
    }
  }

  // Heavy tenant: every primary bucket of its tables points to an empty
  // overflow bucket in the upper half of its window. Its share of all-false
  // keys is eight times the others', because five times gives only about
  // 3.6 times their false positives per lookup with five slots a family.
  if (heavy >= 0) {
    false_share[heavy] = 0.4;
    const swl::TenantConfig& tc = b.config.tenant[heavy];
    uint64_t spare = tc.window_base + (uint64_t{1} << (tc.window_log2 - 1));
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = tc.bank[tc.active_bank].family[f];
      for (uint64_t i = 0; i < (uint64_t{1} << fc.table_log2); i++) {
        uint64_t address = fc.table_base + 64 * i;
        if (swl::get_header(b.tables->memory().read(address)).overflow_valid) continue;
        b.tables->link(address, spare);
        spare += 64;
      }
    }
  }

  b.program();
  measure_memory(b);
  start_sources();
}

void Backlog::count_lookup(unsigned tenant, const LookupRecord& record) {
  Counts& c = counts[tenant];
  c.lookups++;
  c.predicted_reads += record.prediction.reads.size();
  for (const swl::BucketRead& read : record.prediction.reads) {
    if (read.overflow) {
      c.overflow_reads++;
      continue;
    }
    for (const swl::Candidate& candidate : record.prediction.candidates) {
      if (candidate.slot == read.slot && candidate.outcome == swl::Outcome::Miss) c.miss_reads++;
    }
  }
}

void Backlog::count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) {
  if (lookup_cycles) counts[tenant].lookup_cycles += *lookup_cycles;
  counts[tenant].results++;
}

void Backlog::count_read(const ArRecord& record, int tenant) {
  if (tenant >= 0 && in_window(record.cycle)) counts[tenant].reads++;
  open_reads_[record.id] = {tenant, record.cycle};
}

void Backlog::count_last_beat(unsigned id, uint64_t cycle) {
  auto it = open_reads_.find(id);
  if (it == open_reads_.end()) return;
  auto [t, issued] = it->second;
  if (t >= 0 && in_window(issued)) counts[t].read_cycles += cycle - issued;
  open_reads_.erase(it);
}

void Backlog::sample() {
  if (!in_window(b.env.cycle())) return;
  reads_outstanding.add(b.memory.outstanding());
  r_queue.add(b.memory.waiting());
}

LookupRequest Backlog::next_request(unsigned tenant) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  if (uniform(rng) < false_share[tenant]) {
    LookupRequest request = false_keys[tenant][rng() % false_keys[tenant].size()];
    request.tag = b.next_tag++;
    return request;
  }
  unsigned family = rng() % 2;
  const std::vector<Route>* list = routes.find(tenant, family);
  Key key = list && uniform(rng) < 0.9 ? swl::random_key_under((*list)[rng() % list->size()], rng)
                                       : swl::random_key(family, rng);
  return b.request(tenant, family, key);
}

bool Backlog::finish() {
  b.env.tick = nullptr;
  bool done = finish_traffic(b);
  if (done) b.check_err_status();
  return done;
}

uint64_t Backlog::total(uint64_t Counts::*field, bool backlogged_only) const {
  uint64_t sum = 0;
  for (unsigned t = 0; t < counts.size(); t++) {
    if (backlogged[t] || !backlogged_only) sum += counts[t].*field;
  }
  return sum;
}

void Backlog::note_occupancy(const char* name) const {
  b.checks.note("%s: reads outstanding at the ports %.1f on average, %llu at most, of %u slots", name,
                reads_outstanding.mean(), static_cast<unsigned long long>(reads_outstanding.peak),
                b.params.reads);
  b.checks.note("%s: reads due and waiting for the R channel %.1f on average, %llu at most", name,
                r_queue.mean(), static_cast<unsigned long long>(r_queue.peak));
}

uint64_t percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = static_cast<size_t>(std::ceil(fraction * static_cast<double>(values.size())));
  return values[std::min(values.size() - 1, rank ? rank - 1 : 0)];
}

void test_perf_throughput(Bench& b) {
  Backlog backlog(b, {});
  backlog.run(4000, 50000);
  double cycles = static_cast<double>(backlog.window_end - backlog.window_start);
  uint64_t lookups = backlog.total(&Backlog::Counts::lookups);
  double mean_reads = lookups ? static_cast<double>(backlog.total(&Backlog::Counts::predicted_reads)) /
                                    static_cast<double>(lookups)
                              : 0.0;
  double rate = static_cast<double>(backlog.total(&Backlog::Counts::results)) / cycles;
  double bound = memory_bound(b, mean_reads);
  double read_rate = static_cast<double>(backlog.total(&Backlog::Counts::reads)) / cycles;
  uint64_t results = backlog.total(&Backlog::Counts::results);
  double in_flight = results ? static_cast<double>(backlog.total(&Backlog::Counts::lookup_cycles)) /
                                   static_cast<double>(results)
                             : 0.0;
  backlog.finish();

  b.checks.check(lookups > 0, "no lookups accepted in the measurement window");
  b.checks.check(rate >= 0.9 * bound, "%.3f lookups per cycle, under 90%% of the bound %.3f", rate, bound);
  b.checks.note("%.3f lookups per cycle, bound %.3f, target %.3f", rate, bound, 0.9 * bound);
  b.checks.note("%.3f reads per lookup, %.3f reads per cycle, %u tenants backlogged, %.0f cycles",
                mean_reads, read_rate, b.tenants(), cycles);
  b.checks.note("%.0f cycles from request to result on average, %.0f lookups in flight", in_flight,
                in_flight * rate);
  backlog.note_occupancy("throughput");
}

// Beat shares of every backlogged tenant against its weight share
void fairness_run(Bench& b, const char* name, const std::vector<uint32_t>& weights, int heavy) {
  Backlog backlog(b, weights, heavy);
  backlog.run(4000, 100000);
  double window = static_cast<double>(backlog.window_end - backlog.window_start);
  uint64_t all_reads = backlog.total(&Backlog::Counts::reads);
  double worst = 1.0;
  std::string shares;
  for (unsigned t = 0; t < b.tenants(); t++) {
    const Backlog::Counts& c = backlog.counts[t];
    double share = all_reads ? static_cast<double>(c.reads) / static_cast<double>(all_reads) : 0.0;
    double ratio = share / backlog.weight_share(t);
    if (std::fabs(ratio - 1.0) > std::fabs(worst - 1.0)) worst = ratio;
    b.checks.check(ratio >= 0.95 && ratio <= 1.05,
                   "%s: tenant %u weight %u has %.4f of the read beats, weight share %.4f (ratio %.3f)",
                   name, t, backlog.weights[t], share, backlog.weight_share(t), ratio);
    char text[32];
    std::snprintf(text, sizeof text, " %u:%.3f", t, ratio);
    shares += text;
  }
  b.checks.check(all_reads > 0, "%s: no reads in the measurement window", name);
  b.checks.note("%s: worst beat share over weight share %.3f, target 0.95 to 1.05", name, worst);
  b.checks.note("%s: ratio by tenant%s", name, shares.c_str());
  backlog.note_occupancy(name);

  // Read mix and reads in flight per tenant
  for (unsigned t = 0; t < b.tenants(); t++) {
    const Backlog::Counts& c = backlog.counts[t];
    if (heavy < 0 && t > 0) continue;
    double lookups = std::max<double>(1.0, static_cast<double>(c.lookups));
    b.checks.note("%s: tenant %u %llu lookups, %.2f reads, %.2f missed primaries and %.2f overflow "
                  "reads per lookup, %.1f reads outstanding on average",
                  name, t, static_cast<unsigned long long>(c.lookups), c.predicted_reads / lookups,
                  c.miss_reads / lookups, c.overflow_reads / lookups, c.read_cycles / window);
  }

  // The loaded tenant must see four times the false positives of the others
  if (heavy >= 0) {
    uint64_t other_misses = 0;
    uint64_t other_lookups = 0;
    for (unsigned t = 0; t < b.tenants(); t++) {
      if (static_cast<int>(t) == heavy) continue;
      other_misses += backlog.counts[t].miss_reads;
      other_lookups += backlog.counts[t].lookups;
    }
    const Backlog::Counts& c = backlog.counts[heavy];
    double loaded = c.lookups ? static_cast<double>(c.miss_reads) / static_cast<double>(c.lookups) : 0.0;
    double others = other_lookups ? static_cast<double>(other_misses) / static_cast<double>(other_lookups) : 0.0;
    double factor = others > 0 ? loaded / others : 0.0;
    b.checks.check(factor >= 4.0, "%s: tenant %d has %.2f false positives per lookup, %.2f times the "
                   "others' %.2f, expected at least 4", name, heavy, loaded, factor, others);
    b.checks.note("%s: tenant %d has %.2f false positives per lookup, %.2f times the others' %.2f", name,
                  heavy, loaded, factor, others);
  }
  backlog.finish();
}

void test_perf_fairness(Bench& b) {
  const unsigned tenants = b.tenants();
  fairness_run(b, "equal weights", std::vector<uint32_t>(tenants, 1), -1);

  // 16, 4 and 1 on the first three tenants, 2 on the rest
  std::vector<uint32_t> weights(tenants, 2);
  weights[0] = 16;
  weights[1] = 4;
  weights[2] = 1;
  fairness_run(b, "weights 16, 4, 1", weights, -1);

  fairness_run(b, "false positives", std::vector<uint32_t>(tenants, 1), 0);
}

// Quotas and weights rewritten while lookups run. A tenant without credits
// shows each new quota in the contexts it holds; under a full backlog a new
// weight with its guarantee moves the tenant's share of the read beats.
void test_quota_changes(Bench& b) {
  std::mt19937_64 rng(b.env.rng()());
  const unsigned tenants = b.tenants();
  swl::Config config = swl::random_config(b.build, rng(), default_options());
  config.tenant[0].guarantee = 8;
  config.tenant[0].shared_max = 0;
  start(b, config);
  RouteSet routes = add_routes(b, 16, rng);
  b.program();
  zero_latency_memory(b);
  b.memory.options.latency_max = 30;
  b.memory.options.reorder = true;
  b.lookups.respect_space = true;
  for (unsigned t = 1; t < tenants; t++) b.credits.grant(t, 3000);
  b.env.wait_until([&b] { return b.credits.idle(); }, 20000, "credit transfers");

  // Light traffic of the other tenants throughout, far below their guarantees
  uint64_t others_sent = 0;
  auto others_accepted = [&b, tenants] {
    uint64_t accepted = 0;
    for (unsigned t = 1; t < tenants; t++) accepted += b.scoreboard->statistics(t).lookups;
    return accepted;
  };
  b.env.tick = [&] {
    if (others_sent - others_accepted() < 2 && b.env.uniform() < 0.15) {
      LookupRequest request = random_request(b, routes, rng, 0.6);
      if (request.tenant == 0) request.tenant = 1 + static_cast<unsigned>(rng() % (tenants - 1));
      b.send(request);
      others_sent++;
    }
  };

  // Tenant 0 offers more lookups than any of its quotas and has no credit
  for (unsigned i = 0; i < 80; i++) b.send(random_request(b, routes, rng, 0.6, 1));
  auto expect_held = [&](unsigned held, unsigned charged, unsigned shared, const std::string& step) {
    b.env.run(600);
    size_t pending = b.scoreboard->pending(0);
    b.checks.check(pending >= held + 3 && pending <= held + 4,
                   "%s: tenant 0 has %zu lookups in the block, expected %u held and 3 or 4 queued",
                   step.c_str(), pending, held);
    b.read(swl::reg::tenant(0, swl::reg::kCharged), charged, false, step + ": CHARGED of tenant 0");
    b.read(swl::reg::kSharedInUse, shared, false, step + ": SHARED_IN_USE");
  };
  auto set_quota = [&](uint16_t offset, uint32_t value, const char* what) {
    uint32_t& field = offset == swl::reg::kGuarantee ? b.config.tenant[0].guarantee : b.config.tenant[0].shared_max;
    field = value;
    b.write(swl::reg::tenant(0, offset), value, false, what);
  };

  // Lookups 1 to 8 take the guarantee, 9 to 14 the shared pool and 15 to 18
  // the raised guarantee. Lowered quotas take nothing back.
  expect_held(8, 8, 0, "guarantee 8");
  set_quota(swl::reg::kSharedMax, 6, "SHARED_MAX raised under traffic");
  expect_held(14, 8, 6, "shared maximum 6");
  set_quota(swl::reg::kGuarantee, 12, "GUARANTEE raised under traffic");
  expect_held(18, 12, 6, "guarantee 12");
  set_quota(swl::reg::kSharedMax, 2, "SHARED_MAX lowered under traffic");
  set_quota(swl::reg::kGuarantee, 4, "GUARANTEE lowered under traffic");
  expect_held(18, 12, 6, "guarantee 4 and shared maximum 2");

  // Six results free guaranteed contexts; the tenant stays above both quotas.
  // Eight more free the last two guaranteed and all six shared contexts, and
  // two new lookups take the shared pool back up to its maximum.
  b.credits.grant(0, 6);
  expect_held(12, 6, 6, "six results");
  b.credits.grant(0, 8);
  expect_held(6, 4, 2, "fourteen results");
  b.checks.check(b.results.received > 0, "no result left during the quota changes");

  b.credits.grant(0, 80);
  finish_traffic(b);
  b.read(swl::reg::tenant(0, swl::reg::kCharged), 0u, false, "CHARGED when idle");
  b.read(swl::reg::kSharedInUse, 0u, false, "SHARED_IN_USE when idle");
  b.lookups.respect_space = false;
  b.env.tick = nullptr;

  // Every tenant backlogged at equal weights, then tenant 0 gets weight 8
  // with a guarantee to match, written while the backlog runs
  Backlog backlog(b, std::vector<uint32_t>(tenants, 1));
  auto share_ratio = [&](double weight_share) {
    uint64_t all = backlog.total(&Backlog::Counts::reads);
    double share = all ? static_cast<double>(backlog.counts[0].reads) / static_cast<double>(all) : 0.0;
    return std::make_pair(share, share / weight_share);
  };
  backlog.run(4000, 20000);
  auto [share_before, ratio_before] = share_ratio(1.0 / tenants);

  const unsigned heavy_weight = 8;
  const uint32_t sum = heavy_weight + tenants - 1;
  const uint32_t light_guarantee = b.params.contexts / sum;
  const uint32_t heavy_guarantee = b.params.contexts - light_guarantee * (tenants - 1);
  b.config.tenant[0].weight = heavy_weight;
  b.write(swl::reg::tenant(0, swl::reg::kWeight), heavy_weight, false, "WEIGHT under a backlog");
  for (unsigned t = 1; t < tenants; t++) {
    b.config.tenant[t].guarantee = light_guarantee;
    b.write(swl::reg::tenant(t, swl::reg::kGuarantee), light_guarantee, false, "GUARANTEE lowered under a backlog");
  }
  // The raise is refused until the lowered tenants have released what they
  // hold above their new guarantees
  auto try_raise = [&] {
    ApbOp op;
    op.write = true;
    op.address = swl::reg::tenant(0, swl::reg::kGuarantee);
    op.data = heavy_guarantee;
    op.what = "GUARANTEE raised under a backlog";
    bool refused = false;
    op.done = [&refused](bool error, uint32_t) { refused = error; };
    b.apb.push(op);
    b.apb_wait();
    return !refused;
  };
  unsigned refusals = 0;
  while (refusals < 40 && !try_raise()) {
    refusals++;
    b.env.run(200);
  }
  b.checks.check(refusals < 40, "GUARANTEE raise to %u refused %u times", heavy_guarantee, refusals);
  b.config.tenant[0].guarantee = heavy_guarantee;
  backlog.counts.assign(tenants, Backlog::Counts{});
  backlog.run(4000, 20000);
  double heavy_share = static_cast<double>(heavy_weight) / sum;
  auto [share_after, ratio_after] = share_ratio(heavy_share);
  backlog.finish();

  b.checks.check(ratio_after >= 0.95 && ratio_after <= 1.05,
                 "tenant 0 at weight %u has %.4f of the read beats, weight share %.4f (ratio %.3f)", heavy_weight,
                 share_after, heavy_share, ratio_after);
  b.checks.note("tenant 0 read-beat share %.4f at weight 1 (ratio %.3f), %.4f at weight %u (ratio %.3f); "
                "the guarantee raise was refused %u times first",
                share_before, ratio_before, share_after, heavy_weight, ratio_after, refusals);
}

// The last tenant sends one lookup at a time among backlogged tenants, each
// with at least one read and no overflow read. Its IPv6 family has a slot in
// every filter bank, and it runs the first half of the window on bank 0,
// whose budget covers every candidate, and the second half on bank 1, whose
// budget of three splits most of its lookups into rounds. A round's memory
// latency is the latency the memory drew for the round's needed read that
// would end last, plus one cycle a beat after the first. The rest of the time
// from the request handshake to result TVALID is the block's own, including
// every wait for the R channel.
void test_perf_latency(Bench& b) {
  const unsigned light = b.tenants() - 1;
  const unsigned beats = b.params.beats_per_bucket;
  const unsigned banks = b.params.banks;
  const unsigned split_budget = 3;
  const int64_t target = 24;
  const size_t most_reads = 8;
  std::mt19937_64 rng(b.env.rng()());

  auto shape = [&](swl::Config& config) {
    std::vector<unsigned> lengths(128);
    for (unsigned i = 0; i < 128; i++) lengths[i] = i + 1;
    std::shuffle(lengths.begin(), lengths.end(), rng);
    lengths.resize(banks);
    std::sort(lengths.begin(), lengths.end(), std::greater<unsigned>());
    for (unsigned bank = 0; bank < 2; bank++) {
      swl::BankConfig& bc = config.tenant[light].bank[bank];
      for (unsigned slot = 0; slot < banks; slot++) bc.family[1].lengths[slot] = static_cast<uint8_t>(lengths[slot]);
      bc.budget = bank == 0 ? b.params.budget_max : split_budget;
    }
  };
  Backlog backlog(b, {}, -1, static_cast<int>(light), shape);

  // Keys of the light tenant that are candidates at a given number of slot
  // lengths and match at none
  std::vector<std::vector<LookupRequest>> crafted(banks + 1);
  for (unsigned count = 2; count <= banks; count++) {
    for (unsigned i = 0; i < 4; i++) {
      unsigned family = count > 8 ? 1 : static_cast<unsigned>(rng() % 2);
      const swl::FamilyConfig& fc = b.config.tenant[light].bank[0].family[family];
      std::vector<unsigned> lengths;
      for (unsigned slot = 0; slot < banks; slot++) {
        if (fc.lengths[slot] != swl::kLenUnused) lengths.push_back(fc.lengths[slot]);
      }
      std::shuffle(lengths.begin(), lengths.end(), rng);
      lengths.resize(std::min<size_t>(count, lengths.size()));
      Key key = swl::random_key(family, rng);
      for (unsigned length : lengths) b.tables->inject_false_positive(light, family, key, length);
      crafted[count].push_back(b.request(light, family, key));
    }
  }
  b.load_filters(false);
  backlog.false_share[light] = 0.0;
  auto light_request = [&] {
    double draw = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
    if (draw >= 0.6) return backlog.next_request(light);
    unsigned count = draw < 0.06 ? static_cast<unsigned>(9 + rng() % (banks - 8))
                                 : static_cast<unsigned>(2 + rng() % 7);
    LookupRequest request = crafted[count][rng() % crafted[count].size()];
    request.tag = b.next_tag++;
    return request;
  };

  struct Read {
    uint64_t address = 0;
    unsigned id = 0;
    uint64_t ar = 0;
    uint64_t latency = 0;  // drawn, plus one cycle a beat after the first
    uint64_t last_beat = 0;
  };
  struct Needed {
    uint64_t address;
    unsigned round;
  };
  struct Sample {
    uint64_t accept = 0;
    unsigned bank = 0;
    std::vector<Needed> needed;
    std::vector<Read> reads;
  };
  struct Worst {
    size_t lookups = 0;
    int64_t cycles = 0;
    void add(int64_t value) { cycles = lookups++ ? std::max(cycles, value) : value; }
  };
  Sample current;
  bool in_flight = false;
  uint64_t next_send = 0;
  int bank_state = 0;  // 0 on bank 0, 1 switching, 2 on bank 1
  std::vector<uint64_t> block_time;
  std::vector<uint64_t> single_block_time;
  std::vector<uint64_t> memory_time;
  std::vector<uint64_t> response_time;
  std::vector<uint64_t> to_first_ar;
  std::vector<uint64_t> to_result;
  std::vector<uint64_t> channel_wait;
  std::vector<uint64_t> stalled;
  std::map<size_t, Worst> by_reads;
  std::map<unsigned, Worst> by_rounds;
  std::array<Worst, 2> by_bank;
  Worst overall;
  Worst wide;
  size_t wide_reads = 0;
  size_t over_target = 0;

  // Bank 1 from the middle of the window, switched while the tenant is idle
  auto tenant_ctrl = [&](uint32_t data, bool last) {
    ApbOp op;
    op.write = true;
    op.address = swl::reg::tenant(light, swl::reg::kTenantCtrl);
    op.data = data;
    op.expect_error = false;
    op.what = "TENANT_CTRL of the light tenant";
    if (last) {
      op.done = [&](bool, uint32_t) {
        b.config.tenant[light].active_bank = 1;
        bank_state = 2;
        next_send = b.env.cycle() + 100;
      };
    }
    b.apb.push(op);
  };

  backlog.on_tick = [&] {
    if (in_flight || bank_state == 1 || b.env.cycle() < next_send) return;
    if (bank_state == 0 && b.env.cycle() >= (backlog.window_start + backlog.window_end) / 2) {
      bank_state = 1;
      tenant_ctrl(0, false);
      tenant_ctrl(2, false);
      tenant_ctrl(3, true);
      return;
    }
    for (unsigned attempt = 0; attempt < 1000; attempt++) {
      LookupRequest request = light_request();
      swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
      bool overflow = std::any_of(prediction.reads.begin(), prediction.reads.end(),
                                  [](const swl::BucketRead& read) { return read.overflow; });
      if (prediction.reads.empty() || overflow) continue;
      current = Sample{};
      current.bank = b.config.tenant[light].active_bank;
      std::map<unsigned, unsigned> round_of;
      for (const swl::BucketRead& read : prediction.reads) round_of[read.slot] = read.round;
      for (const swl::Candidate& candidate : prediction.candidates) {
        if (!candidate.probed) break;
        current.needed.push_back({candidate.address, round_of[candidate.slot]});
        if (candidate.outcome != swl::Outcome::Miss) break;
      }
      b.send(request);
      in_flight = true;
      return;
    }
  };
  backlog.on_accept = [&](const LookupRecord& record, uint64_t cycle) {
    if (record.request.tenant == light) current.accept = cycle;
  };
  backlog.on_ar = [&](const ArRecord& record, int tenant) {
    if (tenant != static_cast<int>(light)) return;
    Read read;
    read.address = record.address;
    read.id = record.id;
    read.ar = record.cycle;
    read.latency = record.latency + record.beats - 1;
    current.reads.push_back(read);
  };
  backlog.on_beat = [&](unsigned id, bool last, uint64_t cycle) {
    if (!last || !in_flight) return;
    for (Read& read : current.reads) {
      if (read.id == id && !read.last_beat) read.last_beat = cycle;
    }
  };
  backlog.on_result = [&](uint64_t word, uint64_t cycle) {
    if (((word >> 16) & 0xF) != light) return;
    in_flight = false;
    next_send = cycle + b.env.range(100, 300);
    if (!backlog.in_window(current.accept)) return;

    // Each needed read, and per round the one that would end last
    std::vector<bool> used(current.reads.size(), false);
    std::vector<const Read*> needed;
    std::map<unsigned, const Read*> ends_last;
    std::map<unsigned, uint64_t> round_end;
    size_t missing = 0;
    for (const Needed& want : current.needed) {
      const Read* match = nullptr;
      for (size_t i = 0; i < current.reads.size() && !match; i++) {
        if (used[i] || current.reads[i].address != want.address || !current.reads[i].last_beat) continue;
        used[i] = true;
        match = &current.reads[i];
      }
      if (!match) {
        missing++;
        continue;
      }
      needed.push_back(match);
      const Read*& last = ends_last[want.round];
      if (!last || match->ar + match->latency > last->ar + last->latency) last = match;
      round_end[want.round] = std::max(round_end[want.round], match->last_beat);
    }
    if (!b.checks.check(missing == 0, "tenant %u lookup accepted at cycle %llu: %zu of its %zu needed reads not seen",
                        light, static_cast<unsigned long long>(current.accept), missing, current.needed.size())) {
      return;
    }

    uint64_t memory = 0;
    uint64_t wait = 0;
    for (const auto& [round, read] : ends_last) {
      memory += read->latency;
      wait += round_end[round] - (read->ar + read->latency);
    }
    const Read* returned_last = *std::max_element(
        needed.begin(), needed.end(), [](const Read* x, const Read* y) { return x->last_beat < y->last_beat; });
    uint64_t first_ar = current.reads.front().ar;
    for (const Read& read : current.reads) first_ar = std::min(first_ar, read.ar);
    uint64_t stall = 0;
    for (uint64_t at : b.memory.r_stalls) {
      if (at < current.accept || at >= returned_last->last_beat) continue;
      stall += std::any_of(needed.begin(), needed.end(), [&](const Read* read) {
        return at >= read->ar + read->latency + 1 - beats && at < read->last_beat;
      });
    }

    uint64_t valid = b.results.first_valid_cycle;
    int64_t own = static_cast<int64_t>(valid - current.accept) - static_cast<int64_t>(memory);
    size_t count = needed.size();
    unsigned rounds = static_cast<unsigned>(ends_last.size());
    if (count > most_reads) {
      wide.add(own);
      if (own == wide.cycles) wide_reads = count;
      return;
    }
    overall.add(own);
    by_reads[count].add(own);
    by_rounds[rounds].add(own);
    by_bank[current.bank].add(own);
    block_time.push_back(static_cast<uint64_t>(std::max<int64_t>(own, 0)));
    if (count == 1) single_block_time.push_back(block_time.back());
    memory_time.push_back(memory);
    response_time.push_back(returned_last->last_beat - returned_last->ar);
    to_first_ar.push_back(first_ar - current.accept);
    to_result.push_back(valid - returned_last->last_beat);
    channel_wait.push_back(wait);
    stalled.push_back(stall);
    if (own > target) over_target++;
    b.checks.check(own <= target,
                   "tenant %u lookup accepted at cycle %llu on bank %u, %zu needed reads in %u rounds: %lld cycles "
                   "of the block's own (memory latency %llu, first AR %llu cycles after the request, result %llu "
                   "after the last needed beat, %llu waiting for the R channel), limit %lld",
                   light, static_cast<unsigned long long>(current.accept), current.bank, count, rounds,
                   static_cast<long long>(own), static_cast<unsigned long long>(memory),
                   static_cast<unsigned long long>(first_ar - current.accept),
                   static_cast<unsigned long long>(valid - returned_last->last_beat),
                   static_cast<unsigned long long>(wait), static_cast<long long>(target));
  };

  b.memory.clear_statistics();
  backlog.run(4000, 100000);
  double window = static_cast<double>(backlog.window_end - backlog.window_start);
  uint64_t lookups = backlog.total(&Backlog::Counts::lookups);
  double mean_reads = lookups ? static_cast<double>(backlog.total(&Backlog::Counts::predicted_reads)) /
                                    static_cast<double>(lookups)
                              : 0.0;
  double rate = static_cast<double>(backlog.total(&Backlog::Counts::results)) / window;
  double bound = memory_bound(b, mean_reads);
  uint64_t span_peak = b.memory.span_peak;
  uint64_t span_peak_end = b.memory.span_peak_end;
  uint64_t stall_cycles = b.memory.r_stall_cycles;
  backlog.finish();

  auto distribution = [](const std::vector<uint64_t>& values) {
    char text[96];
    std::snprintf(text, sizeof text, "50%% %llu, 90%% %llu, 99%% %llu, worst %llu cycles",
                  static_cast<unsigned long long>(percentile(values, 0.5)),
                  static_cast<unsigned long long>(percentile(values, 0.9)),
                  static_cast<unsigned long long>(percentile(values, 0.99)),
                  static_cast<unsigned long long>(percentile(values, 1.0)));
    return std::string(text);
  };
  auto mean = [](const std::vector<uint64_t>& values) {
    double sum = 0;
    for (uint64_t value : values) sum += static_cast<double>(value);
    return sum / std::max<double>(1.0, static_cast<double>(values.size()));
  };
  auto worst_by = [](const auto& table, const char* unit) {
    std::string text;
    for (const auto& [key, figures] : table) {
      char part[64];
      std::snprintf(part, sizeof part, "%s%zu %s %lld (%zu)", text.empty() ? "" : ", ", static_cast<size_t>(key),
                    unit, static_cast<long long>(figures.cycles), figures.lookups);
      text += part;
    }
    return text;
  };

  // Target, then the rate of the others and the grant rate in the same run
  b.checks.check(block_time.size() >= 50, "only %zu lookups of tenant %u measured", block_time.size(), light);
  b.checks.check(by_bank[0].lookups >= 20 && by_bank[1].lookups >= 20,
                 "only %zu lookups on bank 0 and %zu on bank 1 measured", by_bank[0].lookups, by_bank[1].lookups);
  b.checks.check(rate >= 0.9 * bound, "%u tenants backlogged at %.3f lookups per cycle, under 90%% of the "
                 "bound %.3f", b.tenants() - 1, rate, bound);
  b.checks.check(span_peak <= 256 + beats, "%llu AR beats in the 256 cycles up to cycle %llu, limit %u",
                 static_cast<unsigned long long>(span_peak), static_cast<unsigned long long>(span_peak_end),
                 256 + beats);
  b.checks.note("%lld cycles of the block's own at worst, target %lld, %zu of %zu lookups of up to %zu needed reads "
                "over it (%zu with one read)",
                static_cast<long long>(overall.cycles), static_cast<long long>(target), over_target,
                block_time.size(), most_reads, single_block_time.size());
  b.checks.note("block's own time: %s", distribution(block_time).c_str());
  b.checks.note("block's own time, lookups with one read: %s", distribution(single_block_time).c_str());
  b.checks.note("block's own time at worst on bank 0 (budget %u) %lld (%zu), on bank 1 (budget %u) %lld (%zu)",
                b.params.budget_max, static_cast<long long>(by_bank[0].cycles), by_bank[0].lookups, split_budget,
                static_cast<long long>(by_bank[1].cycles), by_bank[1].lookups);
  b.checks.note("block's own time at worst by needed reads, with the number of lookups: %s",
                worst_by(by_reads, "reads").c_str());
  b.checks.note("block's own time at worst by rounds, with the number of lookups: %s",
                worst_by(by_rounds, "rounds").c_str());
  b.checks.note("lookups of more than %zu needed reads, apart: %zu, %lld cycles of the block's own at worst (%zu "
                "reads)",
                most_reads, wide.lookups, static_cast<long long>(wide.cycles), wide_reads);
  b.checks.note("request to the first AR: %s", distribution(to_first_ar).c_str());
  b.checks.note("last needed R beat to result TVALID: %s", distribution(to_result).c_str());
  b.checks.note("R channel wait of the needed reads past their memory latency: %s", distribution(channel_wait).c_str());
  b.checks.note("R channel stalls with a needed beat due: %s, %llu stall cycles in all",
                distribution(stalled).c_str(), static_cast<unsigned long long>(stall_cycles));
  b.checks.note("memory latency of a lookup: mean %.1f, 99%% %llu, worst %llu cycles", mean(memory_time),
                static_cast<unsigned long long>(percentile(memory_time, 0.99)),
                static_cast<unsigned long long>(percentile(memory_time, 1.0)));
  b.checks.note("AR to last beat of the needed read that returned last: mean %.1f, 99%% %llu, worst %llu cycles",
                mean(response_time), static_cast<unsigned long long>(percentile(response_time, 0.99)),
                static_cast<unsigned long long>(percentile(response_time, 1.0)));
  b.checks.note("%u tenants backlogged at %.3f lookups per cycle, bound %.3f, target %.3f (%.3f reads per lookup)",
                b.tenants() - 1, rate, bound, 0.9 * bound, mean_reads);
  b.checks.note("%llu AR beats in any 256 cycles at most, limit %u", static_cast<unsigned long long>(span_peak),
                256 + beats);
  backlog.note_occupancy("latency");
}

const std::vector<TestCase> kTests = {
    {"random", test_random},
    {"false_positive", test_false_positive},
    {"prefix_lengths", test_prefix_lengths},
    {"zero_candidates", test_zero_candidates},
    {"disabled_tenant", test_disabled_tenant},
    {"read_errors", test_read_errors},
    {"overflow_window", test_overflow_window},
    {"serial_reads", test_serial_reads},
    {"budget_rounds", test_budget_rounds},
    {"latency", test_latency},
    {"throughput", test_throughput},
    {"arready_hold", test_arready_hold},
    {"slot_exhaustion", test_slot_exhaustion},
    {"credit_backpressure", test_credit_backpressure},
    {"credit_quota", test_credit_quota},
    {"completion_bound", test_completion_bound},
    {"decision_wait", test_decision_wait},
    {"decision_run", test_decision_run},
    {"decision_loaded", test_decision_loaded},
    {"decision_burst", test_decision_burst},
    {"early_turn_held", test_early_turn_held},
    {"result_marks", test_result_marks},
    {"reset_first_cycle", test_reset_first_cycle},
    {"reset_mid_traffic", test_reset_mid_traffic},
    {"random_init", test_random_init, true},
    {"registers", test_registers},
    {"isolation_enable", test_isolation_enable},
    {"isolation_random", test_isolation_random},
    {"check_status_bits", test_check_status_bits},
    {"statistics", test_statistics, true},
    {"quota_changes", test_quota_changes},
    {"perf_throughput", test_perf_throughput},
    {"perf_fairness", test_perf_fairness},
    {"fairness_weights", test_fairness_weights},
    {"fairness_large_weights", test_fairness_large_weights},
    {"fairness_heavy", test_fairness_heavy},
    {"sparse_service", test_sparse_service},
    {"fairness_mixed", test_fairness_mixed},
    {"latency_mixed", test_latency_mixed},
    {"fairness_bursty", test_fairness_bursty},
    {"apb_reset_edge", test_apb_reset_edge},
    {"perf_latency", test_perf_latency},
    {"update_random", test_update_random},
    {"update_bucket_race", test_update_bucket_race},
    {"update_torn_slot", test_update_torn_slot},
    {"update_overflow", test_update_overflow},
    {"update_longer_add", test_update_longer_add},
    {"update_spare_reuse", test_update_spare_reuse},
    {"update_delete_fence", test_update_delete_fence},
    {"update_delete_group", test_update_delete_group},
    {"update_delete_burst", test_update_delete_burst},
    {"update_delete_readd", test_update_delete_readd},
    {"update_delete_group_epoch", test_update_delete_group_epoch},
    {"update_delete_group_tenants", test_update_delete_group_tenants},
    {"update_delete_nested_pair", test_update_delete_nested_pair},
    {"update_bad_tenant_in_group", test_update_bad_tenant_in_group},
    {"update_spare_after_failed_delete", test_update_spare_after_failed_delete},
    {"update_spare_unused", test_update_spare_unused},
    {"update_unwritten_entry", test_update_unwritten_entry},
    {"update_length_write_error", test_update_length_write_error},
    {"update_same_bucket", test_update_same_bucket},
    {"update_slow_head", test_update_slow_head},
    {"update_fence_liveness", test_update_fence_liveness},
    {"update_delete_other_tenant", test_update_delete_other_tenant},
    {"update_spare_failed_tenants", test_update_spare_failed_tenants},
    {"update_spare_failure_responded", test_update_spare_failure_responded},
    {"update_spare_after_failed_read", test_update_spare_after_failed_read},
    {"update_spare_failed_before_accept", test_update_spare_failed_before_accept},
    {"update_spare_after_failed_check", test_update_spare_after_failed_check},
    {"update_replace_covering", test_update_replace_covering},
    {"update_delete_behind_adds", test_update_delete_behind_adds},
    {"update_delete_past_add", test_update_delete_past_add},
    {"update_delete_group_split", test_update_delete_group_split},
    {"update_epoch_mid_group", test_update_epoch_mid_group},
    {"update_held_one_tenant", test_update_held_one_tenant},
    {"update_delete_behind_filter_write", test_update_delete_behind_filter_write},
    {"update_delete_freed_add", test_update_delete_freed_add},
    {"update_delete_nested_consecutive", test_update_delete_nested_consecutive},
    {"update_reset", test_update_reset},
    {"update_epoch_renumber", test_update_epoch_renumber},
    {"update_epoch_credits", test_update_epoch_credits},
    {"update_epoch_refused", test_update_epoch_refused},
    {"update_epoch_random", test_update_epoch_random},
    {"update_errors", test_update_errors},
    {"update_write_errors", test_update_write_errors},
    {"update_rsp_backpressure", test_update_rsp_backpressure},
    {"update_check_rows", test_update_check_rows},
    {"error_status", test_error_status},
    {"statistics_scope", test_statistics_scope},
    {"isolation_switch", test_isolation_switch},
    {"isolation_filter_words", test_isolation_filter_words},
    {"isolation_neighbours", test_isolation_neighbours},
    {"isolation_enable_retry", test_isolation_enable_retry},
    {"perf_update", test_perf_update},
    {"perf_update_double", test_perf_update_double},
    {"perf_update_replace_one_tenant", test_perf_update_replace_one_tenant},
    {"perf_update_replace_spread", test_perf_update_replace_spread},
    {"perf_update_replace_one_tenant_double", test_perf_update_replace_one_tenant_double},
    {"perf_update_replace_spread_double", test_perf_update_replace_spread_double},
};

}  // namespace

const std::vector<TestCase>& test_cases() { return kTests; }
