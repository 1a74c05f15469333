#include "tb_update_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>

using swl::Key;
using swl::LookupRequest;
using swl::Route;
using swl::UpdateCommand;
using swl::UpdateContext;
using swl::UpdateOp;
using swl::UpdateResponse;
using swl::UpdateStatus;
using swl::UpdateStep;

namespace {

// Update agents, the update model and the checks that join them to a bench
class Updates {
 public:
  explicit Updates(Bench& bench);
  ~Updates();

  // Reset and a configuration with empty tables; routes go in through
  // b.tables before take_tables
  void start(const swl::Config& config);
  // Programs the block, loads the filters and hands the tables to the model
  void take_tables();

  void send(const UpdateCommand& command, const UpdateContext& context = {});
  // One command with nothing else in flight; returns its response
  std::optional<UpdateResponse> run(const UpdateCommand& command, const UpdateContext& context = {});
  bool wait_responses(uint64_t limit = 400000);
  // One lookup with nothing else in flight, its result and read count exact
  void lookup(unsigned tenant, unsigned family, const Key& key, const char* what);
  bool drain(uint64_t limit = 800000);
  // Drains, then compares the memory with the model, read totals with their
  // bounds and the update bits of ERR_STATUS
  void finish();

  UpdateCommand add(const Route& route, int bank = -1) { return software->add(route, bank); }
  UpdateCommand remove(const Route& route, int bank = -1) { return software->remove(route, bank); }
  LookupRequest request(unsigned tenant, unsigned family, const Key& key) { return b.request(tenant, family, key); }
  uint64_t primary(const Route& route) const { return software->bucket_index(route, b.config.tenant[route.tenant].active_bank); }
  // Routes of one tenant and family whose primary bucket is the given one
  std::vector<Route> routes_for_bucket(unsigned tenant, unsigned family, uint64_t bucket, unsigned count,
                                       int length = -1);
  bool expect(const UpdateResponse& response, UpdateStatus status, std::optional<UpdateStep> step,
              const char* what);

  Bench& b;
  std::mt19937_64 rng;
  UpdateDriver driver;
  UpdateResponseMonitor responses;
  UpdateWatchdog watchdog;
  AxiWriteMemory writes;
  swl::MemoryImage memory;
  std::unique_ptr<swl::UpdateModel> model;
  std::unique_ptr<swl::UpdateScoreboard> board;
  std::unique_ptr<swl::UpdateSoftware> software;

  std::vector<UpdateCommand> sent;
  std::vector<UpdateResponse> received;
  std::vector<uint64_t> reads_seen;
  std::vector<bool> starved;        // tenants that get no credits from the top-up
  uint64_t lookups_accepted = 0;
  uint64_t results = 0;
  unsigned switches_in_flight = 0;
  uint32_t expected_errors = 0;
  bool drain_done_expected = false;
  std::function<void()> on_tick;
  std::function<void(uint64_t word, uint64_t cycle)> on_result;
  std::function<void(const UpdateResponse&, const UpdateCommand&)> on_response;
  std::function<void(const LookupRequest&, uint64_t cycle)> on_accept;

 private:
  // Spare refusal sampling: responses before this cycle, and whether the
  // last cycle took a command
  uint64_t responses_before_cycle_ = 0;
  bool taken_last_cycle_ = false;
  std::function<void(const LookupRequest&, uint64_t)> saved_accept_;
  std::function<void(uint64_t, uint64_t)> saved_result_;
  std::function<void(const ArRecord&)> saved_ar_;
};

Updates::Updates(Bench& bench)
    : b(bench),
      rng(bench.env.rng()()),
      driver(bench.env),
      responses(bench.env),
      watchdog(bench.env, driver, responses),
      writes(bench.env, bench.params) {
  b.env.add(&driver);
  b.env.add(&responses);
  b.env.add(&watchdog);
  b.env.add(&writes);
  b.ports.update_agents = true;
  b.env.watchdog = 20000;
  saved_accept_ = b.lookups.on_accept;
  saved_result_ = b.results.on_result;
  saved_ar_ = b.memory.on_ar;

  // Reads of each lookup for the RREADY check, from the tables as they
  // stand at its acceptance: the update model's once it holds them, before
  // that the bench's. A lookup overlapping an update command of its tenant
  // may need no read (LookupWindows).
  b.lookups.on_accept = [this](const LookupRequest& request, uint64_t cycle) {
    lookups_accepted++;
    if (board) board->lookup_accepted(request);
    if (request.tenant < b.tenants()) {
      swl::Prediction prediction =
          model ? swl::predict(b.config, model->filters(), model->memory(), request)
                : swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
      b.windows.predicted(request.tenant, prediction.reads.size());
    }
    if (on_accept) on_accept(request, cycle);
  };
  b.results.on_result = [this](uint64_t word, uint64_t cycle) {
    results++;
    if (board) {
      std::string message = board->result(word);
      b.checks.check(message.empty(), "%s", message.c_str());
    }
    if (on_result) on_result(word, cycle);
  };
  watchdog.held = [this] {
    bool starving = std::find(starved.begin(), starved.end(), true) != starved.end();
    return starving || responses.hold_low || writes.hold_awready || writes.hold_wready || writes.hold_bvalid ||
           b.memory.hold_arready || b.results.hold_low;
  };
  b.memory.on_ar = [this](const ArRecord& record) {
    int tenant = swl::tenant_of_address(b.config, record.address);
    if (tenant < 0) {
      b.checks.fail("read of 0x%010llx outside every tenant window", static_cast<unsigned long long>(record.address));
    } else {
      reads_seen[tenant]++;
    }
  };
  writes.on_write = [this](const WriteRecord& record) {
    if (swl::tenant_of_address(b.config, record.address) < 0) {
      b.checks.fail("write of 0x%010llx outside every tenant window", static_cast<unsigned long long>(record.address));
    }
  };
  driver.on_accept = [this](const UpdateCommand& command, uint64_t) {
    if (board) {
      if (board->presented() == board->accepted()) board->update_presented(responses_before_cycle_);
      board->update_accepted(command);
    }
    taken_last_cycle_ = true;
    b.windows.update_accepted(command.tenant & 0xF);
    if (command.op == static_cast<unsigned>(UpdateOp::EpochSwitch)) switches_in_flight++;
  };
  b.apb.switch_in_flight = [this] { return switches_in_flight > 0; };
  responses.on_response = [this](uint32_t word, uint64_t) {
    UpdateResponse response = UpdateResponse::unpack(word);
    if (!board || board->responses() >= sent.size()) {
      b.checks.fail("update response with no command: %s", swl::to_string(response).c_str());
      return;
    }
    const UpdateCommand command = sent[board->responses()];
    b.windows.update_responded(command.tenant & 0xF);
    for (const std::string& message : board->update_response(word)) b.checks.fail("%s", message.c_str());
    received.push_back(response);
    if (command.op == static_cast<unsigned>(UpdateOp::EpochSwitch) && switches_in_flight) switches_in_flight--;
    if (response.status != UpdateStatus::Ok) {
      expected_errors |= swl::kErrUpdate;
      software->undo(command);
    } else if (command.op == static_cast<unsigned>(UpdateOp::EpochSwitch)) {
      drain_done_expected = true;
    }
    if (on_response) on_response(response, command);
  };
}

Updates::~Updates() {
  b.checks.note("longest wait for an update response: %llu cycles",
                static_cast<unsigned long long>(watchdog.longest_wait));
  b.env.tick = nullptr;
  b.apb.switch_in_flight = nullptr;
  b.lookups.on_accept = saved_accept_;
  b.results.on_result = saved_result_;
  b.memory.on_ar = saved_ar_;
}

void Updates::start(const swl::Config& config) {
  b.reset();
  b.use_config(config);
  board.reset();
  model.reset();
  software.reset();
  sent.clear();
  received.clear();
  switches_in_flight = 0;
  reads_seen.assign(b.tenants(), 0);
  starved.assign(b.tenants(), false);
  expected_errors = 0;
  drain_done_expected = false;
  writes.fail = nullptr;
  b.memory.plan_halves = nullptr;
}

void Updates::take_tables() {
  b.program();
  model.reset(new swl::UpdateModel(b.config));
  model->load(*b.tables);
  memory = model->memory();
  b.memory.attach(&memory);
  writes.attach(&memory);
  board.reset(new swl::UpdateScoreboard(*model));
  software.reset(new swl::UpdateSoftware(*model));
  software->count_existing(b.tables->routes(), 0);
  software->next_tag = 0x100;

  for (unsigned t = 0; t < b.tenants(); t++) {
    if (!starved[t]) b.credits.grant(t, 4000);
  }
  responses_before_cycle_ = 0;
  taken_last_cycle_ = false;
  b.env.tick = [this] {
    // A command presented in the last cycle and not taken was first
    // presented then, unless an earlier cycle presented it already
    if (board && b.env.pins().update_valid && !taken_last_cycle_ && board->presented() == board->accepted()) {
      board->update_presented(responses_before_cycle_);
    }
    taken_last_cycle_ = false;
    responses_before_cycle_ = board ? board->responses() : 0;

    if (b.credits.idle()) {
      for (unsigned t = 0; t < b.tenants(); t++) {
        if (!starved[t] && b.credits.counter(t) < 2000) b.credits.grant(t, 4000);
      }
    }
    if (on_tick) on_tick();
  };
  b.env.wait_until([this] { return b.credits.idle(); }, 20000, "credit transfers");
}

void Updates::send(const UpdateCommand& command, const UpdateContext& context) {
  if (board->contexts.size() < sent.size()) board->contexts.resize(sent.size());
  board->contexts.push_back(context);
  sent.push_back(command);
  driver.push(command);
}

bool Updates::wait_responses(uint64_t limit) {
  return b.env.wait_until([this] { return board->responses() == sent.size() && driver.idle(); }, limit,
                          "update responses");
}

std::optional<UpdateResponse> Updates::run(const UpdateCommand& command, const UpdateContext& context) {
  size_t before = received.size();
  send(command, context);
  if (!wait_responses() || received.size() != before + 1) return std::nullopt;
  b.env.run(8);
  return received.back();
}

bool Updates::expect(const UpdateResponse& response, UpdateStatus status, std::optional<UpdateStep> step,
                     const char* what) {
  bool ok = b.checks.check(response.status == status, "%s: status %s, expected %s", what,
                           swl::to_string(response.status), swl::to_string(status));
  if (step) {
    ok &= b.checks.check(response.step == *step, "%s: step %s, expected %s", what, swl::to_string(response.step),
                         swl::to_string(*step));
  }
  return ok;
}

void Updates::lookup(unsigned tenant, unsigned family, const Key& key, const char* what) {
  LookupRequest request = b.request(tenant, family, key);
  swl::Prediction prediction = swl::predict(b.config, model->filters(), model->memory(), request);
  uint64_t reads_before = b.memory.ar_count;
  uint64_t results_before = results;
  b.send(request);
  bool done = b.env.wait_until([&] { return results == results_before + 1 && b.memory.idle(); }, 20000, what);
  b.env.run(16);
  if (!done) return;
  uint64_t reads = b.memory.ar_count - reads_before;
  b.checks.check(reads == prediction.reads.size(), "%s: key %s made %llu reads, expected %zu (%s)", what,
                 swl::to_string(key, family).c_str(), static_cast<unsigned long long>(reads),
                 prediction.reads.size(), swl::to_string(prediction.result).c_str());
}

bool Updates::drain(uint64_t limit) {
  for (unsigned t = 0; t < b.tenants(); t++) starved[t] = false;
  b.results.hold_low = false;
  b.memory.hold_arready = false;
  responses.hold_low = false;
  writes.hold_awready = false;
  writes.hold_wready = false;
  writes.hold_bvalid = false;
  bool done = b.env.wait_until(
      [this] {
        return b.lookups.idle() && driver.idle() && board->pending_lookups() == 0 &&
               board->pending_updates() == 0 && b.memory.idle() && writes.idle();
      },
      limit, "lookups and updates to finish");
  if (!done) {
    b.checks.note("%zu lookups, %zu updates outstanding, %zu reads and %zu writes at the memory",
                  board->pending_lookups(), board->pending_updates(), b.memory.outstanding(), writes.outstanding());
    return false;
  }
  b.env.run(64);
  return true;
}

void Updates::finish() {
  if (!drain()) return;
  b.checks.check(!b.env.pins().arvalid && !b.env.pins().awvalid && !b.env.pins().wvalid,
                 "memory traffic with nothing in flight");

  // Memory against the model
  std::vector<std::string> differences = model->compare(memory);
  for (size_t i = 0; i < differences.size() && i < 12; i++) b.checks.fail("%s", differences[i].c_str());
  if (differences.size() > 12) b.checks.note("%zu differences in all", differences.size());
  b.checks.check(differences.empty(), "memory matches the model in %zu buckets", memory.buckets().size());

  // Read totals
  for (unsigned t = 0; t < b.tenants(); t++) {
    uint64_t low = board->exact_reads(t) + board->low_reads(t);
    uint64_t high = board->exact_reads(t) + board->high_reads(t);
    b.checks.check(reads_seen[t] >= low && reads_seen[t] <= high, "tenant %u: %llu reads, expected %llu to %llu", t,
                   static_cast<unsigned long long>(reads_seen[t]), static_cast<unsigned long long>(low),
                   static_cast<unsigned long long>(high));
  }

  // Update and drain causes; lookup causes are checked by the lookup tests
  if (drain_done_expected) {
    b.env.wait_until([this] { return b.apb.idle(); }, 1000, "APB");
    b.read(swl::reg::kDrainBusy, 0u, false, "DRAIN_BUSY when idle");
    expected_errors |= swl::kErrDrainDone;
  }
  const uint32_t mask = swl::kErrUpdate | swl::kErrDrainDone;
  uint32_t status = b.read(swl::reg::kErrStatus, {}, false, "ERR_STATUS");
  b.checks.check((status & mask) == expected_errors, "ERR_STATUS 0x%x, expected update and drain bits 0x%x", status,
                 expected_errors);
  if (status) b.write(swl::reg::kErrStatus, status, false, "clear ERR_STATUS");
  b.checks.note("%llu lookups (%llu exact, %llu beside updates), %zu update commands, %zu routes",
                static_cast<unsigned long long>(lookups_accepted), static_cast<unsigned long long>(board->exact()),
                static_cast<unsigned long long>(board->overlapped()), sent.size(), model->routes());
}

std::vector<Route> Updates::routes_for_bucket(unsigned tenant, unsigned family, uint64_t bucket, unsigned count,
                                              int length) {
  std::vector<Route> found;
  for (unsigned attempt = 0; attempt < 400000 && found.size() < count; attempt++) {
    Route route = swl::random_route(b.config, tenant, family, rng);
    if (length >= 0) {
      route.length = static_cast<unsigned>(length);
      route.prefix = swl::random_key(family, rng).masked(route.length);
    }
    if (primary(route) != bucket) continue;
    bool duplicate = false;
    for (const Route& other : found) duplicate |= other.length == route.length && other.prefix == route.prefix;
    if (model->route(tenant, family, route.length, route.prefix)) duplicate = true;
    if (!duplicate) found.push_back(route);
  }
  if (found.size() < count) b.checks.fail("found %zu of %u routes for bucket 0x%llx", found.size(), count,
                                          static_cast<unsigned long long>(bucket));
  return found;
}

// Stimulus

void stress_memory(Bench& b) {
  b.memory.options.latency_min = 8;
  b.memory.options.latency_max = 90;
  b.memory.options.arready_rate = 0.7;
  b.memory.options.rvalid_gap = 0.15;
  b.memory.options.reorder = true;
  b.memory.options.interleave = true;
}

void stress_writes(Updates& u) {
  u.writes.options.latency_min = 4;
  u.writes.options.latency_max = 150;
  u.writes.options.awready_rate = 0.6;
  u.writes.options.wready_rate = 0.6;
  u.writes.options.bvalid_gap = 0.2;
  u.writes.options.reorder = true;
}

void measure_memory(Bench& b) {
  b.memory.options.latency_min = 200;
  b.memory.options.latency_max = 400;
  b.memory.options.arready_rate = 1.0;
  b.memory.options.rvalid_gap = 0.0;
}

// Single-round budgets keep the read count of a lookup within three reads of
// its prediction for each command beside it
swl::RandomConfigOptions update_options(const Bench& b, unsigned table_log2) {
  swl::RandomConfigOptions options;
  options.v4_slots = 8;
  options.v6_slots = 8;
  options.table_log2 = table_log2;
  options.budget = b.params.budget_max;
  return options;
}

void add_initial_routes(Bench& b, unsigned per_family, std::mt19937_64& rng, unsigned tenants = 0) {
  for (unsigned t = 0; t < (tenants ? tenants : b.tenants()); t++) {
    for (unsigned f = 0; f < 2; f++) {
      for (unsigned i = 0; i < per_family; i++) b.tables->add(swl::random_route(b.config, t, f, rng));
    }
  }
}

LookupRequest lookup_near(Updates& u, const std::vector<Route>& routes, unsigned tenant_limit = 0) {
  Bench& b = u.b;
  if (!routes.empty() && u.rng() % 10 < 8) {
    const Route& route = routes[u.rng() % routes.size()];
    if (!tenant_limit || route.tenant < tenant_limit) {
      return b.request(route.tenant, route.family, swl::random_key_under(route, u.rng));
    }
  }
  unsigned tenant = u.rng() % (tenant_limit ? tenant_limit : b.tenants());
  unsigned family = u.rng() % 2;
  return b.request(tenant, family, swl::random_key(family, u.rng));
}

// A random ADD or DELETE over the live routes: new routes, next-hop changes,
// deletes of present routes and of absent ones
UpdateCommand random_update(Updates& u, std::vector<Route>& live, unsigned tenant_limit = 0) {
  Bench& b = u.b;
  unsigned pick = u.rng() % 100;
  unsigned tenant = u.rng() % (tenant_limit ? tenant_limit : b.tenants());
  unsigned family = u.rng() % 2;
  if (pick < 45 || live.empty()) {
    Route route = swl::random_route(b.config, tenant, family, u.rng);
    live.push_back(route);
    return u.add(route);
  }
  size_t index = u.rng() % live.size();
  Route route = live[index];
  if (pick < 65) {
    route.nexthop = u.rng() & 0xFFFFFF;
    live[index] = route;
    return u.add(route);
  }
  if (pick < 95) {
    live.erase(live.begin() + static_cast<long>(index));
    return u.remove(route);
  }
  Route absent = swl::random_route(b.config, tenant, family, u.rng);
  return u.remove(absent);
}

// Tests

}  // namespace

// Random ADD and DELETE streams beside random lookups with backpressure on
// every port
void test_update_random(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 24, u.rng);
  u.take_tables();
  std::vector<Route> live = b.tables->routes();

  stress_memory(b);
  stress_writes(u);
  b.lookups.gap = 0.2;
  b.results.ready_rate = 0.8;
  u.responses.ready_rate = 0.6;
  u.driver.gap = 0.6;

  const unsigned lookups = b.build == swl::Build::Large ? 24000 : 15000;
  const unsigned updates = lookups / 12;
  for (unsigned i = 0; i < updates; i++) u.send(random_update(u, live));
  for (unsigned i = 0; i < lookups; i++) b.send(lookup_near(u, live));
  b.env.wait_until([&] { return b.lookups.idle() && u.driver.idle(); }, 4000000, "traffic accepted");
  u.drain();

  // The tables as the commands left them, lookups alone
  uint64_t exact_before = u.board->exact();
  for (unsigned i = 0; i < lookups / 4; i++) b.send(lookup_near(u, live));
  u.finish();
  b.checks.check(u.board->exact() >= exact_before + lookups / 4, "lookups after the commands were not exact");

  unsigned counts[11] = {};
  for (const UpdateResponse& response : u.received) counts[static_cast<unsigned>(response.status) % 11]++;
  b.checks.note("responses: %u OK, %u full, %u not found, %u other errors", counts[0], counts[4], counts[5],
                static_cast<unsigned>(u.received.size()) - counts[0] - counts[4] - counts[5]);
  b.checks.check(u.board->overlapped() > lookups / 4, "only %llu lookups overlapped an update",
                 static_cast<unsigned long long>(u.board->overlapped()));
}

namespace {

// Keys under every route of a list
std::vector<LookupRequest> keys_under(Updates& u, const std::vector<Route>& routes, unsigned per_route) {
  std::vector<LookupRequest> requests;
  for (const Route& route : routes) {
    for (unsigned i = 0; i < per_route; i++) {
      requests.push_back(u.request(route.tenant, route.family, swl::random_key_under(route, u.rng)));
    }
  }
  return requests;
}

void send_shuffled(Updates& u, std::vector<LookupRequest> requests) {
  std::shuffle(requests.begin(), requests.end(), u.rng);
  for (LookupRequest& request : requests) {
    request.tag = u.b.next_tag++;
    u.b.send(request);
  }
}

// Table buckets of the model with no valid entry and no overflow link
std::vector<uint64_t> empty_buckets(Updates& u, unsigned tenant, unsigned family, unsigned count) {
  std::vector<uint64_t> found;
  const swl::FamilyConfig& fc = u.b.config.tenant[tenant].bank[0].family[family];
  for (uint64_t index = 0; index < (uint64_t{1} << fc.table_log2) && found.size() < count; index++) {
    const uint64_t bucket = (fc.table_base >> 6) + index;
    const swl::BucketHeader header = swl::get_header(u.model->memory().read(bucket << 6));
    if (header.entry_valid == 0 && !header.overflow_valid) found.push_back(bucket);
  }
  return found;
}

// Live routes of a tenant and family whose primary bucket is the given one
std::vector<Route> live_in_bucket(Updates& u, const std::vector<Route>& live, unsigned tenant, unsigned family,
                                  uint64_t bucket) {
  std::vector<Route> found;
  for (const Route& route : live) {
    if (route.tenant == tenant && route.family == family && u.primary(route) == bucket) found.push_back(route);
  }
  return found;
}

}  // namespace

// Updates to the buckets that lookups are reading: next-hop changes, inserts
// and deletes in one IPv4 and one IPv6 bucket under a steady stream of
// lookups for keys of those buckets
void test_update_bucket_race(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 2)));
  add_initial_routes(b, 4, u.rng);
  u.take_tables();
  std::vector<Route> live = b.tables->routes();
  b.memory.options.latency_min = 60;
  b.memory.options.latency_max = 240;
  b.memory.options.reorder = true;
  u.writes.options.latency_min = 2;
  u.writes.options.latency_max = 40;
  b.lookups.gap = 0.5;

  unsigned rounds = 30;
  for (unsigned round = 0; round < rounds; round++) {
    for (unsigned family = 0; family < 2; family++) {
      std::vector<Route> in_table;
      for (const Route& route : live) {
        if (route.tenant == 0 && route.family == family) in_table.push_back(route);
      }
      if (in_table.empty()) continue;
      const Route& anchor = in_table[u.rng() % in_table.size()];
      uint64_t bucket = u.primary(anchor);
      std::vector<Route> neighbours = live_in_bucket(u, live, 0, family, bucket);

      // One command on the bucket: next hop, insert or delete
      unsigned pick = round % 3;
      if (pick == 0) {
        Route changed = anchor;
        changed.nexthop = u.rng() & 0xFFFFFF;
        for (Route& route : live) {
          if (route.tenant == 0 && route.family == family && route.length == changed.length &&
              route.prefix == changed.prefix) {
            route = changed;
          }
        }
        u.send(u.add(changed));
      } else if (pick == 1) {
        std::vector<Route> fresh = u.routes_for_bucket(0, family, bucket, 1);
        if (!fresh.empty()) {
          live.push_back(fresh[0]);
          neighbours.push_back(fresh[0]);
          u.send(u.add(fresh[0]));
        }
      } else {
        const Route victim = neighbours[u.rng() % neighbours.size()];
        live.erase(std::remove_if(live.begin(), live.end(),
                                  [&](const Route& route) {
                                    return route.tenant == victim.tenant && route.family == victim.family &&
                                           route.length == victim.length && route.prefix == victim.prefix;
                                  }),
                   live.end());
        u.send(u.remove(victim));
      }
      send_shuffled(u, keys_under(u, neighbours, 6));
    }
    b.env.wait_until([&] { return b.lookups.queued() < 8; }, 200000, "lookups of the round");
  }
  u.finish();
  b.checks.check(u.board->overlapped() > 200, "only %llu lookups overlapped an update",
                 static_cast<unsigned long long>(u.board->overlapped()));
}

// DELETE X and then ADD Y into the same entry while lookups for X run with
// the entry half of their reads taken at the AR and the header half at the
// end, so that a read spans the ADD. A lookup that starts after the DELETE's
// response must never find X.
void test_update_torn_slot(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 2)));
  add_initial_routes(b, 2, u.rng);
  u.take_tables();
  b.memory.options.latency_min = 150;
  b.memory.options.latency_max = 300;
  u.writes.options.latency_min = 2;
  u.writes.options.latency_max = 12;
  b.lookups.gap = 0.6;

  for (unsigned family = 0; family < 2; family++) {
    const swl::FamilyConfig& fc = b.config.tenant[1].bank[0].family[family];
    const unsigned length = fc.lengths[0];
    const uint64_t bucket = (fc.table_base >> 6) + 1;
    const unsigned entries = swl::entries_per_bucket(family);

    // Fill the bucket so that X sits in an entry of the upper 32 bytes
    std::vector<Route> routes = u.routes_for_bucket(1, family, bucket, entries + 1, static_cast<int>(length));
    if (routes.size() < entries + 1) return;
    uint8_t used = swl::get_header(u.model->memory().read(bucket << 6)).entry_valid;
    unsigned upper = family == swl::kFamilyV4 ? 2 : 1;
    size_t next = 0;
    for (unsigned index = 0; index < upper; index++) {
      if ((used >> index) & 1) continue;
      auto response = u.run(u.add(routes[next++]));
      if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "fill below the torn entry");
    }
    Route x = routes[next++];
    Route y = routes[next++];
    auto response = u.run(u.add(x));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD X");
    auto where = u.model->locate(x, bucket << 6);
    b.checks.check(where && where->first == (bucket << 6) && where->second >= upper,
                   "X is not in the upper half of its bucket");

    // Entry half early, header half late, for reads of this bucket
    const uint64_t address = bucket << 6;
    b.memory.plan_halves = [address](uint64_t read_address, uint64_t issue, uint64_t due,
                                     std::array<uint64_t, 2>& sample_at) {
      if (read_address != address) return;
      sample_at[1] = issue + 1;
      sample_at[0] = due;
    };
    for (unsigned round = 0; round < 16; round++) {
      // X's filter bits stay set, as when another prefix shares them, so
      // lookups for X keep reading the bucket
      UpdateCommand remove = u.remove(x);
      u.software->undo(remove);
      remove.filter_valid = false;
      response = u.run(remove);
      if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "DELETE X");
      u.send(u.add(y));
      for (unsigned i = 0; i < 60; i++) {
        b.send(u.request(1, family, swl::random_key_under(i % 3 ? x : y, u.rng)));
      }
      u.drain();
      std::swap(x, y);
    }
    b.memory.plan_halves = nullptr;
  }
  u.finish();
}

// Full bucket, spare use, inserts into the overflow bucket, a full overflow
// bucket, and the overflow bucket emptied and unlinked, one command at a time
void test_update_overflow(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 3, u.rng);
  u.take_tables();
  stress_writes(u);
  const unsigned tenant = 0;

  for (unsigned family = 0; family < 2; family++) {
    const swl::FamilyConfig& fc = b.config.tenant[tenant].bank[0].family[family];
    const uint64_t bucket = (fc.table_base >> 6) + 5 + family;
    const unsigned n = swl::entries_per_bucket(family);
    const uint8_t used = swl::get_header(u.model->memory().read(bucket << 6)).entry_valid;
    const unsigned free_entries = n - static_cast<unsigned>(__builtin_popcount(used));
    std::vector<Route> routes = u.routes_for_bucket(tenant, family, bucket, free_entries + n + 1);
    if (routes.size() < free_entries + n + 1) return;
    auto check_all = [&](const char* what) {
      for (const Route& route : routes) u.lookup(tenant, family, swl::random_key_under(route, u.rng), what);
    };
    auto step = [&](UpdateCommand command, UpdateStatus status, std::optional<UpdateStep> expected_step,
                    const char* what) {
      auto response = u.run(command);
      if (response) u.expect(*response, status, expected_step, what);
      check_all(what);
    };

    // Fill the primary bucket
    size_t next = 0;
    for (unsigned i = 0; i < free_entries; i++) step(u.add(routes[next++]), UpdateStatus::Ok, UpdateStep::None, "fill");

    // Full without a spare, then with one
    UpdateCommand no_spare = u.add(routes[next]);
    no_spare.spare_valid = false;
    step(no_spare, UpdateStatus::Full, std::nullopt, "full bucket without a spare");
    UpdateCommand with_spare = u.add(routes[next]);
    b.checks.check(with_spare.spare_valid, "software gave no spare for a full bucket");
    step(with_spare, UpdateStatus::Ok, UpdateStep::None, "spare linked");
    const uint64_t overflow = with_spare.spare_bucket;
    next++;

    // Inserts into the overflow bucket until it is full
    for (unsigned i = 1; i < n; i++) step(u.add(routes[next++]), UpdateStatus::Ok, UpdateStep::None, "overflow insert");
    UpdateCommand spare_again = u.add(routes[next]);
    auto spare = u.software->allocate_spare(tenant);
    spare_again.spare_valid = spare.has_value();
    spare_again.spare_bucket = spare ? *spare >> 6 : 0;
    step(spare_again, UpdateStatus::Full, std::nullopt, "bucket and overflow full");

    // Next hop in the overflow bucket
    Route changed = routes[free_entries + 1];
    changed.nexthop ^= 0x5A5A5A;
    routes[free_entries + 1] = changed;
    step(u.add(changed), UpdateStatus::Ok, UpdateStep::None, "next hop in the overflow bucket");

    // With a free entry in the primary, a route of the overflow bucket is
    // still found there and changed in place, not added a second time
    step(u.remove(routes[0]), UpdateStatus::Ok, UpdateStep::None, "primary entry freed");
    changed.nexthop ^= 0x0F0F0F;
    routes[free_entries + 1] = changed;
    step(u.add(changed), UpdateStatus::Ok, UpdateStep::None, "next hop in the overflow with a free primary entry");

    // Empty the overflow bucket; the last DELETE unlinks it
    for (unsigned i = 0; i < n; i++) {
      step(u.remove(routes[free_entries + i]), UpdateStatus::Ok, UpdateStep::None, "overflow delete");
    }
    b.checks.check(!swl::get_header(u.memory.read(bucket << 6)).overflow_valid,
                   "overflow bucket 0x%llx still linked after its last entry went",
                   static_cast<unsigned long long>(overflow));
    step(u.remove(routes[free_entries]), UpdateStatus::NotFound, std::nullopt, "DELETE of a deleted route");

    // A new spare links again
    step(u.add(routes[next]), UpdateStatus::Ok, UpdateStep::None, "second spare linked");
  }
  u.finish();
}

// ADD of a longer prefix and DELETE of a shorter one that covers the same
// keys, sent back to back for two tenants at once, with lookups filtered in
// between: a lookup must find the shorter or the longer route, never the
// default
void test_update_longer_add(Bench& b) {
  Updates u(b);
  const unsigned tenants = 2;
  swl::Config config = swl::random_config(b.build, u.rng(), update_options(b, 6));
  for (unsigned t = 0; t < tenants; t++) {
    for (unsigned f = 0; f < 2; f++) {
      config.tenant[t].bank[0].family[f].default_valid = true;
      config.tenant[t].bank[0].family[f].default_nexthop = 0xDEF000 + 2 * t + f;
    }
    config.tenant[t].bank[1] = config.tenant[t].bank[0];
  }
  u.start(config);
  add_initial_routes(b, 8, u.rng);
  u.take_tables();
  measure_memory(b);
  u.writes.options.latency_min = 50;
  u.writes.options.latency_max = 300;
  b.lookups.gap = 0.5;

  unsigned defaults = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant < tenants && result.status != swl::Status::Hit) defaults++;
  };

  // Two tenants at once, so that their DELETEs fence at the same time
  for (unsigned family = 0; family < 2; family++) {
    for (unsigned round = 0; round < 6; round++) {
      std::vector<Route> shorter_routes;
      std::vector<Route> longer_routes;
      for (unsigned t = 0; t < tenants; t++) {
        const swl::FamilyConfig& fc = b.config.tenant[t].bank[0].family[family];
        const unsigned longer = fc.lengths[0];
        const unsigned shorter = fc.lengths[fc.valid_slots() - 1];
        Key key = swl::random_key(family, u.rng);
        shorter_routes.push_back({t, family, key.masked(shorter), shorter, static_cast<uint32_t>(u.rng() & 0xFFFFFF)});
        longer_routes.push_back({t, family, key.masked(longer), longer, static_cast<uint32_t>(u.rng() & 0xFFFFFF)});
        auto response = u.run(u.add(shorter_routes.back()));
        if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "shorter route");
      }

      // Longer in, shorter out; then shorter in, longer out
      for (unsigned t = 0; t < tenants; t++) u.send(u.add(longer_routes[t]));
      for (unsigned t = 0; t < tenants; t++) u.send(u.remove(shorter_routes[t]));
      for (unsigned t = 0; t < tenants; t++) u.send(u.add(shorter_routes[t]));
      for (unsigned t = 0; t < tenants; t++) u.send(u.remove(longer_routes[t]));
      for (unsigned i = 0; i < 160; i++) {
        const Route& route = longer_routes[i % tenants];
        b.send(u.request(route.tenant, family, swl::random_key_under(route, u.rng)));
      }
      u.drain();
      for (unsigned t = 0; t < tenants; t++) u.run(u.remove(shorter_routes[t]));
    }
  }
  b.checks.check(defaults == 0, "%u lookups under a covered key got no route", defaults);
  u.finish();
}

// A DELETE empties an overflow bucket and unlinks it, and the next command,
// an ADD under another primary, takes the same bucket as its spare. The
// spare write must wait for the DELETE's writes, or the new route is lost.
void test_update_spare_reuse(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 200;
  u.writes.options.latency_max = 200;
  u.writes.options.reorder = true;
  b.lookups.gap = 0.7;

  // Last B of the emptying DELETE's unlink and the spare write's data
  uint64_t unlink_response = 0;
  uint64_t spare_data = 0;
  uint64_t unlink_address = 0;
  uint64_t spare_address = 0;
  u.writes.on_response = [&](const WriteRecord& record) {
    if (record.address == unlink_address && (record.strobe & 1)) unlink_response = b.env.cycle();
  };
  u.writes.on_write = [&, window_check = u.writes.on_write](const WriteRecord& record) {
    window_check(record);
    if (record.address == spare_address && record.strobe == ~uint64_t{0}) spare_data = record.cycle;
  };

  for (unsigned family = 0; family < 2; family++) {
    const swl::FamilyConfig& fc = b.config.tenant[2].bank[0].family[family];
    const uint64_t bucket_a = (fc.table_base >> 6) + 3;
    const uint64_t bucket_b = (fc.table_base >> 6) + 9;
    const unsigned n = swl::entries_per_bucket(family);
    std::vector<Route> in_a = u.routes_for_bucket(2, family, bucket_a, n + 8);
    std::vector<Route> in_b = u.routes_for_bucket(2, family, bucket_b, n + 8);
    if (in_a.size() < n + 8 || in_b.size() < n + 8) return;

    // Both primaries full; A links a spare X holding one route
    for (unsigned i = 0; i < n; i++) {
      u.run(u.add(in_a[i]));
      u.run(u.add(in_b[i]));
    }
    UpdateCommand first = u.add(in_a[n]);
    auto response = u.run(first);
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "spare X under A");
    uint64_t spare = first.spare_bucket;

    // X moves between the primaries, one route at a time
    Route held = in_a[n];
    for (unsigned round = 0; round < 8; round++) {
      bool to_b = round % 2 == 0;
      Route next = to_b ? in_b[n + round] : in_a[n + round];
      UpdateCommand take = u.add(next);
      take.spare_valid = true;
      take.spare_bucket = spare;
      unlink_address = (to_b ? bucket_a : bucket_b) << 6;
      spare_address = spare << 6;
      unlink_response = 0;
      spare_data = 0;
      u.send(u.remove(held));
      u.send(take);
      for (unsigned i = 0; i < 30; i++) {
        b.send(u.request(2, family, swl::random_key_under(i % 2 ? next : held, u.rng)));
      }
      u.drain();
      if (u.received.size() >= 2) {
        u.expect(u.received[u.received.size() - 2], UpdateStatus::Ok, UpdateStep::None, "DELETE emptying X");
        u.expect(u.received.back(), UpdateStatus::Ok, UpdateStep::None, "ADD taking X as its spare");
      }
      b.checks.check(unlink_response && spare_data >= unlink_response,
                     "spare bucket written at cycle %llu, the unlink's write response came at %llu",
                     static_cast<unsigned long long>(spare_data), static_cast<unsigned long long>(unlink_response));
      u.lookup(2, family, swl::random_key_under(next, u.rng), "route in the reused spare");
      held = next;
    }
  }
  u.finish();
}

namespace {

// Regions of half the usual size, so that the upper half of every bank is
// free for a fresh region; no guarantees, so one tenant can hold nearly
// every context
swl::Config epoch_config(Bench& b, std::mt19937_64& rng) {
  swl::Config config = swl::random_config(b.build, rng(), update_options(b, 6));
  unsigned log2 = config.tenant[0].bank[0].family[0].region_log2 - 1;
  for (unsigned t = 0; t < b.tenants(); t++) {
    config.tenant[t].guarantee = 0;
    config.tenant[t].shared_max = b.params.contexts;
    for (unsigned bank = 0; bank < 2; bank++) {
      for (unsigned f = 0; f < 2; f++) {
        swl::FamilyConfig& fc = config.tenant[t].bank[bank].family[f];
        fc.region_log2 = log2;
        fc.region_base = (2 * t + f) << log2;
      }
    }
  }
  return config;
}

// IPv4 lengths of tenant 0 with one length added in the middle, in a fresh
// region of the upper half
void renumber(Bench& b, swl::Config& config, unsigned tenant, unsigned bank, bool fresh_region,
              unsigned& added) {
  swl::FamilyConfig& fc = config.tenant[tenant].bank[bank].family[0];
  std::vector<unsigned> lengths;
  for (unsigned slot = 0; slot < b.params.banks; slot++) {
    if (fc.lengths[slot] != swl::kLenUnused) lengths.push_back(fc.lengths[slot]);
  }
  added = 0;
  for (size_t i = 0; i + 1 < lengths.size() && !added; i++) {
    if (lengths[i] - lengths[i + 1] >= 2) added = lengths[i] - 1;
  }
  if (!added) return;
  lengths.push_back(added);
  std::sort(lengths.rbegin(), lengths.rend());
  if (lengths.size() > b.params.banks) lengths.pop_back();
  fc.lengths.fill(swl::kLenUnused);
  for (size_t i = 0; i < lengths.size(); i++) fc.lengths[i] = static_cast<uint8_t>(lengths[i]);
  if (fresh_region) fc.region_base = (2 * b.tenants() + 2 * tenant) << fc.region_log2;
}

void write_bank(Bench& b, unsigned tenant, unsigned bank, const char* what) {
  for (const swl::ApbWrite& write : swl::bank_writes(b.config, tenant, bank)) {
    b.write(write.address, write.data, false, what);
  }
}

}  // namespace

// An epoch switch that adds an active length in the middle of tenant 0's
// IPv4 lengths, so every shorter slot moves to another filter bank, with up
// to 500 lookups in flight. Software fills a fresh region and adds the new
// length's entries, then switches. Lookups admitted before the switch must
// keep the old lengths and those after it must use the new ones.
void test_update_epoch_renumber(Bench& b) {
  Updates u(b);
  swl::Config config = epoch_config(b, u.rng);
  unsigned added = 0;
  renumber(b, config, 0, 1, true, added);
  u.start(config);
  b.checks.check(added != 0, "no room for a new length");
  std::vector<Route> old_routes;
  for (unsigned i = 0; i < 60; i++) {
    Route route = swl::random_route(b.config, 0, 0, u.rng);
    if (b.tables->add(route) != swl::AddStatus::LengthInactive) old_routes.push_back(route);
  }
  add_initial_routes(b, 6, u.rng);
  u.take_tables();
  measure_memory(b);

  // New length below existing routes, in the shadow bank's table and region
  u.software->count_existing(old_routes, 1);
  std::vector<Route> new_routes;
  for (const Route& route : old_routes) {
    if (route.length <= added || new_routes.size() >= 24) continue;
    Route deeper = route;
    deeper.length = added;
    deeper.prefix = route.prefix.masked(added);
    deeper.nexthop = u.rng() & 0xFFFFFF;
    bool duplicate = false;
    for (const Route& other : new_routes) duplicate |= other.prefix == deeper.prefix;
    if (!duplicate) new_routes.push_back(deeper);
  }
  for (unsigned i = 0; i < 12; i++) {
    Route route = swl::random_route(b.config, 0, 0, u.rng, 1);
    route.length = added;
    route.prefix = route.prefix.masked(added);
    new_routes.push_back(route);
  }
  for (const Route& route : new_routes) u.send(u.add(route, 1));
  for (const UpdateCommand& command : u.software->fill_region(0, 0, 1)) u.send(command);
  u.wait_responses();
  for (const UpdateResponse& response : u.received) {
    u.expect(response, UpdateStatus::Ok, UpdateStep::None, "filling the shadow bank");
  }

  // Lookups held in flight by result backpressure
  const unsigned in_flight = std::min(500u, b.params.contexts - 8);
  std::vector<Route> keys = old_routes;
  keys.insert(keys.end(), new_routes.begin(), new_routes.end());
  b.results.hold_low = true;
  for (unsigned i = 0; i < in_flight; i++) {
    const Route& route = keys[u.rng() % keys.size()];
    b.send(u.request(0, 0, swl::random_key_under(route, u.rng)));
  }
  b.env.wait_until([&] { return b.lookups.idle(); }, 400000, "lookups in flight");
  uint32_t holding = 0;
  for (unsigned attempt = 0; attempt < 200 && holding != in_flight; attempt++) {
    holding = b.read(swl::reg::kSharedInUse, {}, false, "SHARED_IN_USE");
    b.env.run(100);
  }
  b.checks.check(holding == in_flight, "%u of %u lookups hold a context", holding, in_flight);
  u.board->mark_admitted(0);
  b.checks.note("%u lookups of tenant 0 in flight at the switch", in_flight);

  auto response = u.run(u.software->epoch_switch(0));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "switch with renumbered lengths");
  b.read(swl::reg::kDrainBusy, 1u, false, "DRAIN_BUSY while the old bank drains");
  b.read(swl::reg::tenant(0, swl::reg::kTenantStatus), 1u | 4u, false, "TENANT_STATUS while draining");
  b.read(swl::reg::tenant(0, swl::reg::kTenantCtrl), 3u, false, "TENANT_CTRL after the switch");

  // Results go, then lookups with the new lengths
  b.results.hold_low = false;
  for (unsigned i = 0; i < 400; i++) {
    const Route& route = keys[u.rng() % keys.size()];
    b.send(u.request(0, 0, swl::random_key_under(route, u.rng)));
  }
  u.drain();
  b.read(swl::reg::kDrainBusy, 0u, false, "DRAIN_BUSY after the drain");
  for (const Route& route : new_routes) u.lookup(0, 0, swl::random_key_under(route, u.rng), "new length after the switch");
  u.finish();
}

// A switch of a tenant that has no credits, so its old bank cannot drain,
// while other tenants' updates and lookups go on and complete; a second
// switch during the drain is refused, and one after the drain succeeds
void test_update_epoch_credits(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 12, u.rng);
  const unsigned held = 1;
  u.starved[held] = true;
  u.take_tables();
  stress_memory(b);
  stress_writes(u);
  std::vector<Route> live = b.tables->routes();

  for (unsigned i = 0; i < 40; i++) {
    const Route& route = live[u.rng() % live.size()];
    b.send(u.request(held, route.family, swl::random_key(route.family, u.rng)));
  }
  b.env.wait_until([&] { return b.lookups.idle(); }, 100000, "lookups of the tenant without credits");
  b.env.run(2000);
  auto response = u.run(u.software->epoch_switch(held));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "switch without credits");
  b.read(swl::reg::kDrainBusy, 1u << held, false, "DRAIN_BUSY without credits");

  // Everyone else: updates and lookups finish
  std::vector<Route> others;
  for (const Route& route : live) {
    if (route.tenant != held) others.push_back(route);
  }
  size_t before = u.received.size();
  size_t sent_before = u.sent.size();
  for (unsigned i = 0; i < 120; i++) {
    UpdateCommand command = random_update(u, others);
    if (command.tenant == held) continue;
    u.send(command);
  }
  for (unsigned i = 0; i < 1500; i++) {
    LookupRequest request = lookup_near(u, others);
    if (request.tenant == held) continue;
    b.send(request);
  }
  bool done = b.env.wait_until(
      [&] {
        bool others_done = true;
        for (unsigned t = 0; t < b.tenants(); t++) {
          if (t != held && u.board->pending_lookups(t)) others_done = false;
        }
        return others_done && b.lookups.idle() && u.board->pending_updates() == 0;
      },
      2000000, "other tenants while one drains without credits");
  b.checks.check(done && u.received.size() - before == u.sent.size() - sent_before,
                 "%zu of the other tenants' %zu updates answered", u.received.size() - before,
                 u.sent.size() - sent_before);
  b.read(swl::reg::kDrainBusy, 1u << held, false, "DRAIN_BUSY still without credits");

  // A second switch while draining
  UpdateContext busy;
  busy.drain_busy = 1;
  response = u.run(u.software->epoch_switch(held), busy);
  if (response) u.expect(*response, UpdateStatus::DrainBusy, UpdateStep::Switch, "second switch during the drain");

  // Credits end the drain, and a switch back succeeds
  u.starved[held] = false;
  b.credits.grant(held, 4000);
  b.env.wait_until([&] { return u.board->pending_lookups(held) == 0; }, 400000, "results after credits");
  b.env.run(200);
  b.read(swl::reg::kDrainBusy, 0u, false, "DRAIN_BUSY after the drain");
  response = u.run(u.software->epoch_switch(held));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "switch after the drain");
  u.finish();
}

// A second switch during a drain, a switch that renumbers lengths in the
// active region and a switch to a bank that fails its checks are refused;
// lookups keep the active bank
void test_update_epoch_refused(Bench& b) {
  Updates u(b);
  u.start(epoch_config(b, u.rng));
  add_initial_routes(b, 10, u.rng);
  u.starved[0] = true;
  u.take_tables();
  stress_memory(b);
  std::vector<Route> live = b.tables->routes();

  // Switch with results held, then again
  for (unsigned i = 0; i < 30; i++) b.send(lookup_near(u, live, 1));
  b.env.wait_until([&] { return b.lookups.idle(); }, 100000, "held lookups");
  b.env.run(1000);
  auto response = u.run(u.software->epoch_switch(0));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "first switch");
  UpdateContext busy;
  busy.drain_busy = 1;
  response = u.run(u.software->epoch_switch(0), busy);
  if (response) u.expect(*response, UpdateStatus::DrainBusy, UpdateStep::Switch, "switch during the drain");
  b.write(swl::reg::family(0, 0, 0, swl::reg::kDefault), 0, true, "shadow write while draining");
  u.starved[0] = false;
  u.drain();

  // Renumbered lengths in the region of the active bank
  unsigned shadow = b.config.tenant[0].active_bank ^ 1;
  unsigned added = 0;
  renumber(b, b.config, 0, shadow, false, added);
  write_bank(b, 0, shadow, "renumbered shadow bank");
  response = u.run(u.software->epoch_switch(0));
  if (response) u.expect(*response, UpdateStatus::Config, UpdateStep::Switch, "renumbered in the active region");

  // A bank that fails its checks
  b.config.tenant[0].bank[shadow] = b.config.tenant[0].bank[shadow ^ 1];
  b.config.tenant[0].bank[shadow].budget = 0;
  write_bank(b, 0, shadow, "shadow bank with budget 0");
  response = u.run(u.software->epoch_switch(0));
  if (response) u.expect(*response, UpdateStatus::Config, UpdateStep::Switch, "shadow bank failing its checks");

  for (unsigned i = 0; i < 300; i++) b.send(lookup_near(u, live, 1));
  u.finish();
  b.read(swl::reg::tenant(0, swl::reg::kTenantCtrl), 1u | (b.config.tenant[0].active_bank << 1), false,
         "TENANT_CTRL after refused switches");
}

// Every check that refuses a command, one command at a time: opcode,
// windows, spares, filter words, full buckets, missing entries, drain busy,
// configuration and read error responses. Each changes nothing.
void test_update_errors(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 4, u.rng);
  u.take_tables();
  const unsigned tenant = 1;
  const swl::TenantConfig& tc = b.config.tenant[tenant];
  const uint64_t window_end = tc.window_base + (uint64_t{1} << tc.window_log2);

  auto refused = [&](UpdateCommand command, UpdateStatus status, std::optional<UpdateStep> step, const char* what,
                     const UpdateContext& context = {}) {
    auto response = u.run(command, context);
    if (response) u.expect(*response, status, step, what);
  };
  auto route_at = [&](unsigned family) {
    Route route = swl::random_route(b.config, tenant, family, u.rng);
    return route;
  };

  // Opcodes and tenants
  for (unsigned op : {0u, 5u, 9u, 15u}) {
    UpdateCommand command = u.add(route_at(0));
    command.op = op;
    refused(command, UpdateStatus::Opcode, UpdateStep::Check, "bad opcode");
  }
  b.read(swl::reg::kErrTenant, tenant, false, "ERR_TENANT after a refused command");
  if (b.tenants() < 16) {
    UpdateCommand command = u.software->epoch_switch(0);
    command.tenant = b.tenants() + 1;
    refused(command, UpdateStatus::Opcode, UpdateStep::Check, "tenant above T");
  }

  // Buckets outside the window
  for (unsigned op : {1u, 2u}) {
    UpdateCommand command = u.add(route_at(op - 1));
    command.op = op;
    command.spare_valid = false;
    command.bucket = window_end >> 6;
    refused(command, UpdateStatus::Window, UpdateStep::Check, "bucket above the window");
    command.bucket = (tc.window_base >> 6) - 1;
    refused(command, UpdateStatus::Window, UpdateStep::Check, "bucket below the window");
  }

  // Spares outside the window or inside a table
  for (unsigned family = 0; family < 2; family++) {
    Route route = route_at(family);
    UpdateCommand command = u.add(route);
    command.spare_valid = true;
    command.spare_bucket = window_end >> 6;
    refused(command, UpdateStatus::Spare, UpdateStep::Check, "spare outside the window");
    for (unsigned table = 0; table < 2; table++) {
      const swl::FamilyConfig& fc = tc.bank[0].family[table];
      command.spare_bucket = (fc.table_base >> 6) + (u.rng() % (1u << fc.table_log2));
      refused(command, UpdateStatus::Spare, UpdateStep::Check, "spare inside a table");
    }
  }

  // Filter words outside the regions
  {
    Route route = route_at(0);
    UpdateCommand command = u.add(route);
    const swl::FamilyConfig& fc = tc.bank[0].family[0];
    command.filter_word = (fc.region_base + (1u << fc.region_log2)) % b.params.bank_words;
    refused(command, UpdateStatus::FilterRegion, UpdateStep::Check, "ADD with a filter word of another region");
    command = u.software->filter_write(tenant, 1, 0, tc.bank[0].family[0].region_base, 0);
    refused(command, UpdateStatus::FilterRegion, UpdateStep::Check, "FILTER_WRITE into the other family's region");
    if (b.params.banks < 32) {
      command = u.software->filter_write(tenant, 0, b.params.banks, fc.region_base, 0);
      refused(command, UpdateStatus::FilterRegion, UpdateStep::Check, "FILTER_WRITE to a bank above NB");
    }
  }

  // Lengths beyond the family
  for (unsigned family = 0; family < 2; family++) {
    UpdateCommand command = u.add(route_at(family));
    command.length = family == swl::kFamilyV4 ? 33 : 129;
    refused(command, UpdateStatus::Config, UpdateStep::Check, "length beyond the family");
  }

  // Full buckets, with and without a linked overflow bucket
  for (unsigned family = 0; family < 2; family++) {
    const swl::FamilyConfig& fc = tc.bank[0].family[family];
    uint64_t bucket = (fc.table_base >> 6) + 2;
    while (swl::get_header(u.model->memory().read(bucket << 6)).overflow_valid) bucket++;
    const unsigned n = swl::entries_per_bucket(family);
    const unsigned used = static_cast<unsigned>(
        __builtin_popcount(swl::get_header(u.model->memory().read(bucket << 6)).entry_valid));
    std::vector<Route> routes = u.routes_for_bucket(tenant, family, bucket, 2 * n + 2);
    if (routes.size() < 2 * n + 2) return;
    size_t next = 0;
    for (unsigned i = used; i < n; i++) u.run(u.add(routes[next++]));
    UpdateCommand command = u.add(routes[next]);
    command.spare_valid = false;
    refused(command, UpdateStatus::Full, std::nullopt, "full bucket, no overflow and no spare");
    u.run(u.add(routes[next++]));
    for (unsigned i = 1; i < n; i++) u.run(u.add(routes[next++]));
    command = u.add(routes[next]);
    auto spare = u.software->allocate_spare(tenant);
    command.spare_valid = true;
    command.spare_bucket = spare ? *spare >> 6 : 0;
    refused(command, UpdateStatus::Full, std::nullopt, "bucket and overflow bucket full");
    u.lookup(tenant, family, swl::random_key_under(routes[next], u.rng), "route refused as full");

    // Entry not found, in the primary and with the overflow read
    refused(u.remove(routes[next]), UpdateStatus::NotFound, std::nullopt, "DELETE of an absent route");
    // The DELETE names a tenant that holds no route of this length and
    // prefix itself. Short random routes can coincide between tenants, and
    // a DELETE removes its own tenant's entry of the same length and prefix.
    Route other = routes[0];
    bool absent = false;
    for (unsigned step = 1; step < b.tenants() && !absent; step++) {
      other.tenant = (tenant + step) % b.tenants();
      absent = !u.model->route(other.tenant, other.family, other.length, other.prefix);
    }
    if (absent) {
      UpdateCommand foreign = u.remove(routes[0]);
      foreign.tenant = other.tenant;
      foreign.bucket = u.software->bucket_index(other, 0);
      foreign.filter_valid = false;
      refused(foreign, UpdateStatus::NotFound, std::nullopt, "DELETE of another tenant's route");
    }
  }

  // Linked overflow pointer outside the window
  {
    const swl::FamilyConfig& fc = tc.bank[0].family[0];
    const uint64_t bucket = (fc.table_base >> 6) + 7;
    swl::Bucket& primary = u.memory.at(bucket << 6);
    swl::BucketHeader header = swl::get_header(primary);
    header.overflow_valid = true;
    header.overflow_ptr = window_end >> 6;
    swl::set_header(primary, header);
    swl::set_header(u.model->memory().at(bucket << 6), header);
    std::vector<Route> routes = u.routes_for_bucket(tenant, 0, bucket, 2);
    if (routes.size() == 2) {
      refused(u.add(routes[0]), UpdateStatus::Window, std::nullopt, "ADD with an overflow pointer outside the window");
      refused(u.remove(routes[1]), UpdateStatus::Window, std::nullopt,
              "DELETE with an overflow pointer outside the window");
    }
  }

  // Read error responses on the primary and on the overflow bucket
  for (unsigned family = 0; family < 2; family++) {
    const swl::FamilyConfig& fc = tc.bank[0].family[family];
    const uint64_t bucket = (fc.table_base >> 6) + 11;
    std::vector<Route> routes = u.routes_for_bucket(tenant, family, bucket, 1);
    if (routes.empty()) continue;
    for (unsigned beat = 0; beat < b.params.beats_per_bucket; beat++) {
      u.memory.mark_error(bucket << 6, 1u << beat);
      u.model->memory().mark_error(bucket << 6, 1u << beat);
      refused(u.add(routes[0]), UpdateStatus::ReadResp, UpdateStep::PrimaryRead, "primary read error");
      u.memory.clear_error(bucket << 6);
      u.model->memory().clear_error(bucket << 6);
    }
    uint64_t linked = (fc.table_base >> 6) + 2;
    while (!swl::get_header(u.model->memory().read(linked << 6)).overflow_valid && linked < (fc.table_base >> 6) + 15) {
      linked++;
    }
    const uint64_t overflow = swl::get_header(u.model->memory().read(linked << 6)).overflow_ptr;
    std::vector<Route> behind = u.routes_for_bucket(tenant, family, linked, 1);
    if (behind.empty()) continue;
    u.memory.mark_error(overflow << 6);
    u.model->memory().mark_error(overflow << 6);
    refused(u.remove(behind[0]), UpdateStatus::ReadResp, UpdateStep::OverflowRead, "overflow read error");
    u.memory.clear_error(overflow << 6);
    u.model->memory().clear_error(overflow << 6);
  }

  // Drain busy and a failed configuration check on switches
  {
    // Results held at the port keep the old bank in use
    const unsigned held = 2 % b.tenants();
    b.results.hold_low = true;
    for (unsigned i = 0; i < 20; i++) b.send(u.request(held, 0, swl::random_key(0, u.rng)));
    b.env.wait_until([&] { return b.lookups.idle(); }, 100000, "held lookups");
    b.env.run(1500);
    refused(u.software->epoch_switch(held), UpdateStatus::Ok, UpdateStep::None, "switch with results held");
    UpdateContext busy;
    busy.drain_busy = 1;
    refused(u.software->epoch_switch(held), UpdateStatus::DrainBusy, UpdateStep::Switch, "switch during a drain",
            busy);
    b.read(swl::reg::kDrainBusy, 1u << held, false, "DRAIN_BUSY with results held");
    u.drain();
    unsigned shadow = b.config.tenant[held].active_bank ^ 1;
    b.config.tenant[held].bank[shadow].family[1].table_log2 = 35;
    write_bank(b, held, shadow, "shadow bank with a bad table size");
    refused(u.software->epoch_switch(held), UpdateStatus::Config, UpdateStep::Switch, "switch failing its checks");
  }
  u.finish();
}

// Write error responses at every write of ADD and DELETE: the command stops
// at the failed write, later writes and the filter word are skipped, and a
// retry succeeds
void test_update_write_errors(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 3, u.rng);
  u.take_tables();
  const unsigned tenant = 3 % b.tenants();
  uint64_t failing = ~uint64_t{0};
  uint64_t failed_address = 0;
  u.writes.fail = [&](const WriteRecord& record) {
    if (record.number != failing) return false;
    failed_address = record.address;
    return true;
  };

  auto expect_ok = [&](const UpdateCommand& command, const char* what) {
    auto response = u.run(command);
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, what);
  };

  // Runs a command whose k-th write fails, checks the step and the address,
  // then the key
  auto fail_at = [&](UpdateCommand command, unsigned k, const Route& route, const char* what) {
    UpdateContext context;
    context.failing_write = static_cast<int>(k);
    swl::UpdatePlan plan = u.model->plan(command, context);
    if (!b.checks.check(plan.status == UpdateStatus::WriteResp, "%s: the command makes only %zu writes", what,
                        plan.writes.size())) {
      return;
    }
    failing = u.writes.writes + k;
    auto response = u.run(command, context);
    failing = ~uint64_t{0};
    if (response) u.expect(*response, UpdateStatus::WriteResp, plan.step, what);
    b.checks.check(failed_address == plan.writes[k].address, "%s: write %u went to 0x%010llx, expected 0x%010llx",
                   what, k, static_cast<unsigned long long>(failed_address),
                   static_cast<unsigned long long>(plan.writes[k].address));
    u.lookup(route.tenant, route.family, swl::random_key_under(route, u.rng), what);
  };

  for (unsigned family = 0; family < 2; family++) {
    const unsigned n = swl::entries_per_bucket(family);
    std::vector<uint64_t> empty = empty_buckets(u, tenant, family, 3);
    if (!b.checks.check(empty.size() == 3, "too few empty buckets")) return;
    std::vector<Route> first_bucket = u.routes_for_bucket(tenant, family, empty[0], 1);
    std::vector<Route> second_bucket = u.routes_for_bucket(tenant, family, empty[1], 1);
    std::vector<Route> third_bucket = u.routes_for_bucket(tenant, family, empty[2], n + 1);
    if (first_bucket.empty() || second_bucket.empty() || third_bucket.size() < n + 1) return;

    // New entry: entry write, then header write, each retried
    Route first = first_bucket[0];
    fail_at(u.add(first), 0, first, "ADD, entry write fails");
    expect_ok(u.add(first), "ADD retried after the entry write");
    Route second = second_bucket[0];
    fail_at(u.add(second), 1, second, "ADD, header write fails");
    expect_ok(u.add(second), "ADD retried after the header write");

    // Next hop
    Route changed = first;
    changed.nexthop ^= 0x00FF00;
    fail_at(u.add(changed), 0, changed, "next hop write fails");
    expect_ok(u.add(changed), "next hop retried");

    // Spare bucket and its link
    for (unsigned i = 0; i < n; i++) expect_ok(u.add(third_bucket[i]), "filling the bucket");
    Route spilled = third_bucket[n];
    fail_at(u.add(spilled), 0, spilled, "spare write fails");
    fail_at(u.add(spilled), 1, spilled, "link write fails");
    expect_ok(u.add(spilled), "spare retried");

    // DELETE: valid bit, deleted length, unlink
    fail_at(u.remove(changed), 0, changed, "DELETE, valid bit write fails");
    fail_at(u.remove(changed), 1, changed, "DELETE, length write fails");
    fail_at(u.remove(spilled), 2, spilled, "DELETE, unlink write fails");
    auto response = u.run(u.remove(spilled));
    if (response) u.expect(*response, UpdateStatus::NotFound, std::nullopt, "DELETE after a failed unlink");
  }
  u.finish();
}

// Update response TREADY held low: updates stop, lookups go on
void test_update_rsp_backpressure(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 16, u.rng);
  u.take_tables();
  stress_memory(b);
  std::vector<Route> live = b.tables->routes();
  b.lookups.gap = 0.3;
  u.on_tick = [&] {
    if (b.lookups.queued() < 4) b.send(lookup_near(u, live));
  };

  // Reference window with responses flowing
  for (unsigned i = 0; i < 40; i++) u.send(random_update(u, live));
  uint64_t start_results = u.results;
  b.env.run(4000);
  uint64_t free_results = u.results - start_results;
  b.checks.check(!u.received.empty(), "no update response before the hold");

  // Responses held
  u.responses.hold_low = true;
  for (unsigned i = 0; i < 400; i++) u.send(random_update(u, live));
  uint64_t held_responses = u.received.size();
  start_results = u.results;
  b.env.run(4000);
  uint64_t accepted_mid = u.driver.accepted;
  b.env.run(4000);
  uint64_t held_results = (u.results - start_results) / 2;
  b.checks.check(u.received.size() == held_responses, "%zu responses while TREADY was low",
                 u.received.size() - held_responses);
  b.checks.check(u.driver.accepted == accepted_mid, "commands still accepted after 4,000 cycles of response "
                 "backpressure (%llu more)", static_cast<unsigned long long>(u.driver.accepted - accepted_mid));
  b.checks.check(held_results * 10 >= free_results * 9,
                 "%llu results per 4,000 cycles with update responses held, %llu without",
                 static_cast<unsigned long long>(held_results), static_cast<unsigned long long>(free_results));
  b.checks.note("%llu results per 4,000 cycles with responses held, %llu without; %llu commands taken",
                static_cast<unsigned long long>(held_results), static_cast<unsigned long long>(free_results),
                static_cast<unsigned long long>(u.driver.accepted));

  u.on_tick = nullptr;
  u.responses.hold_low = false;
  u.finish();
}

namespace {

// Command streams of the update rate runs
enum class UpdateMix {
  Churn,           // next-hop changes, DELETEs and ADDs of churn routes
  ReplaceOne,      // ADD of a new route, then DELETE of an old one, tenant 0
  ReplaceSpread,   // the same, tenants in turn
};

// Every tenant backlogged at memory latency 200 to 400 cycles, a quarter of
// the buckets linked to overflow buckets, and the lookup rate measured
// against the memory bound of the window's own lookups, first without
// updates and then with one update per given number of lookups. With a
// target, the fall may be at most the update engine's share of the read
// arbitration, UPDATE_WEIGHT over UPDATE_WEIGHT plus the sum of the tenant
// weights, and every command offered in the window must be answered but
// those still in flight at its end.
void run_perf_update(Bench& b, unsigned lookups_per_update, UpdateMix mix, bool target) {
  Updates u(b);
  const unsigned tenants = b.tenants();
  swl::Config config = swl::random_config(b.build, u.rng(), update_options(b, 10));
  for (unsigned t = 0; t < tenants; t++) {
    config.tenant[t].weight = 1;
    config.tenant[t].guarantee = b.params.contexts / tenants;
    config.tenant[t].shared_max = 0;
  }
  u.start(config);
  add_initial_routes(b, 64, u.rng);
  std::vector<Route> live = b.tables->routes();
  std::vector<uint64_t> cursor(tenants);
  for (unsigned t = 0; t < tenants; t++) {
    const swl::TenantConfig& tc = b.config.tenant[t];
    cursor[t] = tc.window_base + (uint64_t{1} << (tc.window_log2 - 1));
  }
  for (size_t i = 0; i < live.size(); i += 4) {
    uint64_t primary = b.tables->primary_address(live[i]);
    if (swl::get_header(b.tables->memory().read(primary)).overflow_valid) continue;
    b.tables->link(primary, cursor[live[i].tenant]);
    b.tables->memory().at(cursor[live[i].tenant]);
    cursor[live[i].tenant] += 64;
  }

  // Churn routes: each DELETE takes one out and the next ADD puts a new one
  // in, so the tables and filters hold as many routes with updates as
  // without them
  const size_t churn_size = 4 * tenants;
  std::vector<Route> churn;
  for (unsigned attempt = 0; churn.size() < churn_size && attempt < 100 * churn_size; attempt++) {
    unsigned tenant = mix == UpdateMix::ReplaceOne ? 0 : static_cast<unsigned>(u.rng() % tenants);
    Route route = swl::random_route(b.config, tenant, u.rng() % 2, u.rng);
    if (b.tables->add(route) == swl::AddStatus::Added) churn.push_back(route);
  }
  b.checks.check(churn.size() == churn_size, "%zu of %zu churn routes placed", churn.size(), churn_size);

  // Replaced routes leave in the order they came in, per tenant
  std::vector<std::deque<Route>> replaceable(tenants);
  for (const Route& route : churn) replaceable[route.tenant].push_back(route);
  u.take_tables();
  measure_memory(b);
  u.writes.options.latency_min = 200;
  u.writes.options.latency_max = 400;
  b.lookups.respect_space = true;

  auto fresh_route = [&](unsigned tenant) {
    Route route;
    do {
      route = swl::random_route(b.config, tenant, u.rng() % 2, u.rng);
    } while (u.model->route(route.tenant, route.family, route.length, route.prefix) ||
             std::any_of(churn.begin(), churn.end(), [&](const Route& other) {
               return other.tenant == route.tenant && other.family == route.family &&
                      other.length == route.length && other.prefix == route.prefix;
             }));
    return route;
  };

  // A replacement adds a new route of its tenant, then deletes that
  // tenant's oldest one
  unsigned replace_tenant = 0;
  bool replace_delete = false;
  auto next_replacement = [&]() {
    if (replace_delete) {
      replace_delete = false;
      Route route = replaceable[replace_tenant].front();
      replaceable[replace_tenant].pop_front();
      churn.erase(std::find_if(churn.begin(), churn.end(), [&](const Route& other) {
        return other.tenant == route.tenant && other.family == route.family && other.length == route.length &&
               other.prefix == route.prefix;
      }));
      return u.remove(route);
    }
    if (mix == UpdateMix::ReplaceSpread) replace_tenant = (replace_tenant + 1) % tenants;
    Route route = fresh_route(replace_tenant);
    churn.push_back(route);
    replaceable[replace_tenant].push_back(route);
    replace_delete = true;
    return u.add(route);
  };

  // A fifth of the commands change next hops of the starting routes, which
  // the lookups use; the rest delete and add churn routes in turn. A new
  // route that the tables already hold is drawn again.
  auto next_update = [&]() {
    if (mix != UpdateMix::Churn) return next_replacement();
    if (u.rng() % 5 == 0) {
      Route route = live[u.rng() % live.size()];
      route.nexthop = u.rng() & 0xFFFFFF;
      return u.add(route);
    }
    if (churn.size() >= churn_size) {
      size_t index = u.rng() % churn.size();
      Route route = churn[index];
      churn.erase(churn.begin() + static_cast<long>(index));
      return u.remove(route);
    }
    Route route = fresh_route(static_cast<unsigned>(u.rng() % tenants));
    churn.push_back(route);
    return u.add(route);
  };

  // Two requests wait at the source for every tenant
  std::vector<unsigned> queued(tenants, 0);
  bool updating = false;
  uint64_t since_update = 0;
  uint64_t window_start = 0;
  uint64_t window_end = 0;
  struct Window {
    uint64_t lookups = 0;
    uint64_t predicted_reads = 0;
    uint64_t results = 0;
    uint64_t offered = 0;
    uint64_t answered = 0;
    uint64_t queued_sum = 0;
    uint64_t queued_peak = 0;
    uint64_t engine_sum = 0;
    uint64_t engine_peak = 0;
    uint64_t full_cycles = 0;
  };
  Window counts;
  auto inside = [&](uint64_t cycle) { return cycle >= window_start && cycle < window_end; };

  u.on_accept = [&](const LookupRequest& request, uint64_t cycle) {
    if (request.tenant < tenants && queued[request.tenant] > 0) queued[request.tenant]--;
    if (inside(cycle)) {
      swl::Prediction prediction = swl::predict(b.config, u.model->filters(), u.model->memory(), request);
      counts.lookups++;
      counts.predicted_reads += prediction.reads.size();
    }
    if (updating && ++since_update >= lookups_per_update) {
      since_update = 0;
      u.send(next_update());
      if (inside(cycle)) counts.offered++;
    }
  };
  u.on_tick = [&] {
    for (unsigned t = 0; t < tenants; t++) {
      while (queued[t] < 2) {
        LookupRequest request = lookup_near(u, live);
        request.tenant = t;
        request.key = swl::random_key(request.family, u.rng);
        const Route& route = live[u.rng() % live.size()];
        if (route.tenant == t && u.rng() % 10 < 9) {
          request.family = route.family;
          request.key = swl::random_key_under(route, u.rng);
        }
        b.send(request);
        queued[t]++;
      }
    }

    // Commands waiting at the source and held by the engine
    if (inside(b.env.cycle())) {
      uint64_t waiting = u.driver.queued();
      uint64_t engine = u.driver.accepted - u.received.size();
      counts.queued_sum += waiting;
      counts.queued_peak = std::max(counts.queued_peak, waiting);
      counts.engine_sum += engine;
      counts.engine_peak = std::max(counts.engine_peak, engine);
      counts.full_cycles += engine >= 4 * b.params.update_contexts;
    }
  };
  u.on_result = [&](uint64_t, uint64_t cycle) {
    if (inside(cycle)) counts.results++;
  };

  // Each command's acceptance, first write, last write response and
  // response. A write belongs to the oldest open command that names its
  // bucket (primary, linked overflow or spare) and uses its AWID.
  struct Timeline {
    unsigned op = 0;
    std::vector<uint64_t> buckets;
    int context = -1;
    uint64_t accept = 0;
    uint64_t first_write = 0;
    uint64_t last_response = 0;
  };
  struct Phases {
    uint64_t count = 0;
    uint64_t written = 0;
    uint64_t to_write = 0;
    uint64_t writing = 0;
    uint64_t to_response = 0;
    uint64_t total = 0;
  };
  std::vector<Timeline> timeline;
  std::map<unsigned, Phases> phases;
  u.driver.on_accept = [&, saved = u.driver.on_accept](const UpdateCommand& command, uint64_t cycle) {
    saved(command, cycle);
    Timeline entry;
    entry.op = command.op;
    entry.accept = cycle;
    uint64_t primary = command.bucket << 6;
    entry.buckets.push_back(primary);
    swl::BucketHeader header = swl::get_header(u.model->memory().read(primary));
    if (header.overflow_valid) entry.buckets.push_back(header.overflow_ptr << 6);
    if (command.spare_valid) entry.buckets.push_back(command.spare_bucket << 6);
    timeline.push_back(entry);
  };
  auto owner = [&](unsigned context, uint64_t address) -> Timeline* {
    for (unsigned pass = 0; pass < 3; pass++) {
      for (size_t i = u.received.size(); i < timeline.size(); i++) {
        Timeline& entry = timeline[i];
        bool named = std::find(entry.buckets.begin(), entry.buckets.end(), address) != entry.buckets.end();
        bool same = entry.context == static_cast<int>(context);
        if ((pass == 0 && same && named) || (pass == 1 && entry.context < 0 && named) || (pass == 2 && same)) {
          return &entry;
        }
      }
    }
    return nullptr;
  };
  u.writes.on_write = [&, window_check = u.writes.on_write](const WriteRecord& record) {
    window_check(record);
    Timeline* entry = owner(record.id, record.address);
    if (!entry) return;
    entry->context = static_cast<int>(record.id);
    if (!entry->first_write) entry->first_write = b.env.cycle();
  };
  u.writes.on_response = [&](const WriteRecord& record) {
    Timeline* entry = owner(record.id, record.address);
    if (entry && entry->context == static_cast<int>(record.id)) entry->last_response = b.env.cycle();
  };
  u.on_response = [&](const UpdateResponse&, const UpdateCommand&) {
    uint64_t now = b.env.cycle();
    if (inside(now)) counts.answered++;
    size_t index = u.received.size() - 1;
    if (index >= timeline.size()) return;
    Timeline& entry = timeline[index];
    Phases& phase = phases[entry.op];
    phase.count++;
    phase.total += now - entry.accept;
    if (entry.first_write && entry.last_response) {
      phase.written++;
      phase.to_write += entry.first_write - entry.accept;
      phase.writing += entry.last_response - entry.first_write;
      phase.to_response += now - entry.last_response;
    }
  };

  const uint64_t window = 150000;
  auto measure = [&](uint64_t warmup) {
    window_start = b.env.cycle() + warmup;
    window_end = window_start + window;
    counts = Window{};
    b.env.run(warmup + window);
    return counts;
  };
  auto bound = [&](const Window& w) {
    double cap = 1.0 / b.params.beats_per_bucket;
    double mean_reads = w.lookups ? static_cast<double>(w.predicted_reads) / static_cast<double>(w.lookups) : 0.0;
    return mean_reads > 0 ? std::min(cap, cap / mean_reads) : cap;
  };
  auto rate = [&](const Window& w) { return static_cast<double>(w.results) / static_cast<double>(window); };

  Window without = measure(4000);
  updating = true;
  Window with = measure(8000);
  updating = false;
  u.on_tick = nullptr;

  const double weight_sum = tenants;
  const double update_weight = b.config.update_weight ? b.config.update_weight : 1;
  const double share = update_weight / (update_weight + weight_sum);
  const double efficiency_without = rate(without) / bound(without);
  const double efficiency_with = rate(with) / bound(with);
  const double fall = efficiency_without > 0 ? 1.0 - efficiency_with / efficiency_without : 1.0;
  const double raw_fall = rate(without) > 0 ? 1.0 - rate(with) / rate(without) : 1.0;
  const double cycles = static_cast<double>(window);

  b.checks.check(without.results > 0 && with.offered > 0, "no lookups or no commands in the windows");
  if (target) {
    b.checks.check(fall <= share,
                   "lookup rate against its memory bound falls by %.2f%% with updates, more than the update "
                   "share %.2f%%", 100 * fall, 100 * share);
    b.checks.check(with.answered + b.params.update_contexts >= with.offered,
                   "%llu commands offered and %llu answered in the window",
                   static_cast<unsigned long long>(with.offered), static_cast<unsigned long long>(with.answered));
  }
  b.checks.note("one update per %u lookups, %llu commands offered and %llu answered in the window",
                lookups_per_update, static_cast<unsigned long long>(with.offered),
                static_cast<unsigned long long>(with.answered));
  b.checks.note("fall %.2f%% against the memory bound, %s %.2f%% (UPDATE_WEIGHT %.0f over %.0f)", 100 * fall,
                target ? "target at most" : "update share", 100 * share, update_weight, update_weight + weight_sum);
  b.checks.note("without updates %.4f lookups per cycle, bound %.4f (%.3f reads per lookup), %.2f%% of it",
                rate(without), bound(without),
                static_cast<double>(without.predicted_reads) / std::max<double>(1.0, static_cast<double>(without.lookups)),
                100 * efficiency_without);
  b.checks.note("with updates %.4f lookups per cycle, bound %.4f (%.3f reads per lookup), %.2f%% of it",
                rate(with), bound(with),
                static_cast<double>(with.predicted_reads) / std::max<double>(1.0, static_cast<double>(with.lookups)),
                100 * efficiency_with);
  b.checks.note("lookup rate falls by %.2f%% before the bound is taken into account", 100 * raw_fall);
  b.checks.note("%.5f commands per cycle offered, %.5f answered, %llu and %llu in %.0f cycles", with.offered / cycles,
                with.answered / cycles, static_cast<unsigned long long>(with.offered),
                static_cast<unsigned long long>(with.answered), cycles);
  b.checks.note("commands accepted and not answered %.1f on average, %llu at most, %u or more in %llu cycles; "
                "waiting at the source %.2f on average, %llu at most",
                with.engine_sum / cycles, static_cast<unsigned long long>(with.engine_peak), 4 * b.params.update_contexts,
                static_cast<unsigned long long>(with.full_cycles), with.queued_sum / cycles,
                static_cast<unsigned long long>(with.queued_peak));
  for (const auto& [op, phase] : phases) {
    double count = static_cast<double>(std::max<uint64_t>(phase.count, 1));
    double written = static_cast<double>(std::max<uint64_t>(phase.written, 1));
    b.checks.note("opcode %u: %llu answered, %.0f cycles from acceptance to response on average; with writes "
                  "%.0f to the first write, %.0f to the last write response, %.0f more to the response", op,
                  static_cast<unsigned long long>(phase.count), phase.total / count, phase.to_write / written,
                  phase.writing / written, phase.to_response / written);
  }
  u.finish();
}

}  // namespace

void test_perf_update(Bench& b) { run_perf_update(b, 64, UpdateMix::Churn, true); }

// Twice the target's update rate, measured without a target of its own
void test_perf_update_double(Bench& b) { run_perf_update(b, 32, UpdateMix::Churn, false); }

// Route replacements at the target's rate, all of one tenant or spread over
// the tenants. The new and the replaced route rarely nest, so the DELETE
// need not wait for the ADD ahead of it.
void test_perf_update_replace_one_tenant(Bench& b) { run_perf_update(b, 64, UpdateMix::ReplaceOne, true); }
void test_perf_update_replace_spread(Bench& b) { run_perf_update(b, 64, UpdateMix::ReplaceSpread, true); }

namespace {

// Tenant 0 with the given IPv4 and IPv6 lengths in both banks
swl::Config lengths_config(Bench& b, std::mt19937_64& rng, const std::vector<unsigned>& v4,
                           const std::vector<unsigned>& v6, unsigned budget, unsigned table_log2) {
  swl::Config config = swl::random_config(b.build, rng(), update_options(b, table_log2));
  for (unsigned f = 0; f < 2; f++) {
    swl::FamilyConfig& fc = config.tenant[0].bank[0].family[f];
    const std::vector<unsigned>& lengths = f == swl::kFamilyV4 ? v4 : v6;
    fc.lengths.fill(swl::kLenUnused);
    for (size_t i = 0; i < lengths.size(); i++) fc.lengths[i] = static_cast<uint8_t>(lengths[i]);
  }
  config.tenant[0].bank[0].budget = budget;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  return config;
}

// Reads of one bucket serve the upper 32 bytes at the AR and the header half
// at the due cycle
void tear_reads(Bench& b, uint64_t address) {
  b.memory.plan_halves = [address](uint64_t read_address, uint64_t issue, uint64_t due,
                                   std::array<uint64_t, 2>& sample_at) {
    if (read_address != address) return;
    sample_at[1] = issue + 1;
    sample_at[0] = due;
  };
}

// Entry index of the bucket holding a route, or -1
int entry_index(Updates& u, const Route& route) {
  auto where = u.model->locate(route, u.primary(route) << 6);
  return where ? static_cast<int>(where->second) : -1;
}

}  // namespace

// DELETE fence with the longer route taking over: IPv4 lengths /24 and /16,
// budget 2, Y the /16 route of key K in entry 2 of its bucket. ADD X (/24 of
// K) and DELETE Y go in back to back with the ADD's write responses held for
// 300 cycles, while lookups of K run every cycle. Every result must be Y or
// X, never the default or a miss.
void test_update_delete_fence(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16}, {64, 48}, 2, 4);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng);
  u.take_tables();
  measure_memory(b);

  unsigned wrong = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant == 0 && result.family == 0 && result.status != swl::Status::Hit) wrong++;
  };
  for (unsigned round = 0; round < 4; round++) {
    // Y in entry 2 of its bucket
    Key key = swl::random_key(0, u.rng);
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    const uint64_t bucket = u.primary(y);
    unsigned used = static_cast<unsigned>(__builtin_popcount(swl::get_header(u.model->memory().read(bucket << 6)).entry_valid));
    if (used < 2) {
      std::vector<Route> fill = u.routes_for_bucket(0, 0, bucket, 2 - used, 16);
      for (const Route& route : fill) u.run(u.add(route));
    }
    auto response = u.run(u.add(y));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD Y");
    b.checks.check(entry_index(u, y) >= 2, "Y is in entry %d, not 2", entry_index(u, y));

    b.lookups.gap = 0.0;
    u.on_tick = [&] {
      if (b.lookups.queued() < 2) b.send(u.request(0, 0, swl::random_key_under(x, u.rng)));
    };
    u.writes.options.latency_min = 300;
    u.writes.options.latency_max = 300;
    u.send(u.add(x));
    u.send(u.remove(y));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    u.writes.options.latency_min = 20;
    u.writes.options.latency_max = 120;
    u.drain();
    size_t count = u.received.size();
    if (count >= 2) {
      u.expect(u.received[count - 2], UpdateStatus::Ok, UpdateStep::None, "ADD X");
      u.expect(u.received[count - 1], UpdateStatus::Ok, UpdateStep::None, "DELETE Y");
    }
    response = u.run(u.remove(x));
  }
  b.checks.check(wrong == 0, "%u lookups of K got no route while X or Y was present", wrong);
  u.finish();
}

// DELETEs that share a flip behind a replacement: IPv4 lengths /24, /16 and
// /8, budget 3, W (/8) and Y (/16) of key K in the table. ADD X (/24 of K),
// DELETE Y and DELETE W go in back to back with write responses held for 300
// cycles, while lookups under X run every cycle. Both DELETEs have their turn
// once X's filter word has landed, so every lookup admitted after their flip
// finds X and the others were decided before Y went. No result may be W, the
// default or a miss.
void test_update_delete_group(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16, 8}, {64, 48, 32}, 3, 4);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng);
  u.take_tables();
  measure_memory(b);

  unsigned wrong = 0;
  uint32_t w_nexthop = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant != 0 || result.family != 0) return;
    if (result.status != swl::Status::Hit || result.nexthop == w_nexthop) wrong++;
  };
  for (unsigned round = 0; round < 4; round++) {
    Key key = swl::random_key(0, u.rng);
    Route w{0, 0, key.masked(8), 8, static_cast<uint32_t>(0x300000 + round)};
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    w_nexthop = w.nexthop;
    for (const Route& route : {w, y}) {
      auto response = u.run(u.add(route));
      if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "initial route");
    }

    b.lookups.gap = 0.0;
    u.on_tick = [&] {
      if (b.lookups.queued() < 2) b.send(u.request(0, 0, swl::random_key_under(x, u.rng)));
    };
    u.writes.options.latency_min = 300;
    u.writes.options.latency_max = 300;
    u.send(u.add(x));
    u.send(u.remove(y));
    u.send(u.remove(w));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    u.writes.options.latency_min = 20;
    u.writes.options.latency_max = 120;
    u.drain();
    size_t count = u.received.size();
    if (count >= 3) {
      u.expect(u.received[count - 3], UpdateStatus::Ok, UpdateStep::None, "ADD X");
      u.expect(u.received[count - 2], UpdateStatus::Ok, UpdateStep::None, "DELETE Y");
      u.expect(u.received[count - 1], UpdateStatus::Ok, UpdateStep::None, "DELETE W");
    }
    w_nexthop = 0;
    auto response = u.run(u.remove(x));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "DELETE X");
  }
  b.checks.check(wrong == 0, "%u lookups under X got W, the default or no route", wrong);
  u.finish();
}

// A spare that an earlier DELETE was to empty, after that DELETE failed a
// write. Primary A is full and links overflow X, which holds only V, and
// primary B is full. DELETE V fails its header write (first run) or its
// length write (second run), so X stays linked under A. ADD W on B naming X
// as its spare, and ADD Z on A, follow back to back. W must be refused with
// UpdErrSpare at the spare write and write nothing, Z goes into X, and X
// stays linked under A only.
void test_update_spare_after_failed_delete(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 100;
  u.writes.options.latency_max = 200;
  b.lookups.gap = 0.7;

  const unsigned tenant = 2 % b.tenants();
  const unsigned family = 1;
  const swl::FamilyConfig& fc = b.config.tenant[tenant].bank[0].family[family];
  const unsigned n = swl::entries_per_bucket(family);
  for (unsigned run = 0; run < 2; run++) {
    const uint64_t bucket_a = (fc.table_base >> 6) + 3 + 8 * run;
    const uint64_t bucket_b = (fc.table_base >> 6) + 5 + 8 * run;
    std::vector<Route> in_a = u.routes_for_bucket(tenant, family, bucket_a, n + 2);
    std::vector<Route> in_b = u.routes_for_bucket(tenant, family, bucket_b, n + 1);
    if (!b.checks.check(in_a.size() == n + 2 && in_b.size() == n + 1, "routes for buckets A and B")) break;
    for (unsigned i = 0; i < n; i++) {
      u.run(u.add(in_a[i]));
      u.run(u.add(in_b[i]));
    }
    const Route v = in_a[n];
    UpdateCommand first = u.add(v);
    auto response = u.run(first);
    if (!response || !u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "V into spare X under A")) break;
    const uint64_t spare = first.spare_bucket;

    // The header write of V's DELETE is its first write, the length write its
    // second
    uint64_t failing = u.writes.writes + run;
    u.writes.fail = [&failing](const WriteRecord& record) { return record.number == failing; };
    UpdateContext context;
    context.failing_write = static_cast<int>(run);
    const Route w = in_b[n];
    const Route z = in_a[n + 1];
    UpdateCommand take = u.add(w);
    take.spare_valid = true;
    take.spare_bucket = spare;
    size_t before = u.received.size();
    u.send(u.remove(v), context);
    u.send(take);
    u.send(u.add(z));
    for (unsigned i = 0; i < 40; i++) {
      const Route& route = i % 3 == 0 ? v : (i % 3 == 1 ? w : z);
      b.send(u.request(tenant, family, swl::random_key_under(route, u.rng)));
    }
    u.drain();
    u.writes.fail = nullptr;
    if (u.received.size() >= before + 3) {
      u.expect(u.received[before], UpdateStatus::WriteResp, std::nullopt, "DELETE V with a failing write");
      u.expect(u.received[before + 1], UpdateStatus::Spare, UpdateStep::SpareWrite, "ADD W with X as its spare");
      u.expect(u.received[before + 2], UpdateStatus::Ok, UpdateStep::None, "ADD Z on A");
    }
    swl::BucketHeader header_a = swl::get_header(u.memory.read(bucket_a << 6));
    swl::BucketHeader header_b = swl::get_header(u.memory.read(bucket_b << 6));
    b.checks.check(header_a.overflow_valid && header_a.overflow_ptr == spare, "X still linked under A");
    b.checks.check(!(header_b.overflow_valid && header_b.overflow_ptr == spare),
                   "X linked under B as well as under A after a failed DELETE (run %u)", run);
  }
  u.finish();
}

namespace {

// Routes of one tenant and family nest when one prefix covers the other
bool nested(const Route& a, const Route& b) {
  if (a.tenant != b.tenant || a.family != b.family) return false;
  unsigned length = std::min(a.length, b.length);
  return a.prefix.masked(length) == b.prefix.masked(length);
}

// Routes of a tenant placed in the tables on distinct primary buckets, none
// nested in another
std::vector<Route> routes_apart(Updates& u, unsigned tenant, unsigned count) {
  Bench& b = u.b;
  std::vector<Route> routes;
  std::set<uint64_t> primaries;
  for (unsigned attempt = 0; routes.size() < count && attempt < 200 * count; attempt++) {
    Route route = swl::random_route(b.config, tenant, u.rng() % 2, u.rng);
    uint64_t primary = b.tables->primary_address(route);
    if (primaries.count(primary)) continue;
    if (std::any_of(routes.begin(), routes.end(), [&](const Route& other) { return nested(route, other); })) continue;
    if (b.tables->add(route) != swl::AddStatus::Added) continue;
    primaries.insert(primary);
    routes.push_back(route);
  }
  b.checks.check(routes.size() == count, "%zu of %u routes placed apart", routes.size(), count);
  return routes;
}

// Lookups under the given routes, one offered whenever fewer than two wait
void look_under(Updates& u, const std::vector<Route>& routes) {
  u.b.lookups.gap = 0.0;
  u.on_tick = [&u, routes] {
    if (u.b.lookups.queued() < 2) {
      const Route& route = routes[u.rng() % routes.size()];
      u.b.send(u.request(route.tenant, route.family, swl::random_key_under(route, u.rng)));
    }
  };
}

// Three configured IPv4 lengths of a tenant, shortest first
std::vector<unsigned> three_lengths(const swl::Config& config, unsigned tenant) {
  std::vector<unsigned> lengths;
  const swl::FamilyConfig& fc = config.tenant[tenant].bank[config.tenant[tenant].active_bank & 1].family[0];
  for (uint8_t length : fc.lengths) {
    if (length != swl::kLenUnused && length > 0 && length <= 32) lengths.push_back(length);
  }
  std::sort(lengths.begin(), lengths.end());
  lengths.erase(std::unique(lengths.begin(), lengths.end()), lengths.end());
  if (lengths.size() > 3) lengths = {lengths[0], lengths[lengths.size() / 2], lengths.back()};
  return lengths;
}

}  // namespace

// A burst of eight DELETEs of tenant 0 on different primary buckets under
// lookups of their routes. Reads take 300 cycles, so the DELETEs have their
// turns within a few cycles of each other and share at most two flips, one
// for the first DELETE and one for the rest after its drain. Their first
// writes must come in at most two clusters.
void test_update_delete_burst(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 4, u.rng);
  const unsigned count = 8;
  std::vector<Route> victims = routes_apart(u, 0, count);
  u.take_tables();
  measure_memory(b);

  const auto window_check = u.writes.on_write;
  for (unsigned round = 0; round < 3; round++) {
    if (round > 0) {
      for (const Route& route : victims) u.run(u.add(route));
    }
    b.memory.options.latency_min = 300;
    b.memory.options.latency_max = 300;
    look_under(u, victims);
    b.env.run(400);

    std::map<unsigned, uint64_t> first_write;
    u.writes.on_write = [&](const WriteRecord& record) {
      window_check(record);
      first_write.emplace(record.id, b.env.cycle());
    };
    size_t before = u.received.size();
    for (const Route& route : victims) u.send(u.remove(route));
    u.wait_responses();
    u.on_tick = nullptr;
    u.writes.on_write = window_check;
    measure_memory(b);
    u.drain();

    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "DELETE of the burst");
    }
    std::vector<uint64_t> cycles;
    for (const auto& [context, cycle] : first_write) cycles.push_back(cycle);
    std::sort(cycles.begin(), cycles.end());
    unsigned clusters = cycles.empty() ? 0 : 1;
    for (size_t i = 1; i < cycles.size(); i++) clusters += cycles[i] - cycles[i - 1] > 64;
    b.checks.check(cycles.size() == count, "%zu DELETEs wrote, expected %u", cycles.size(), count);
    b.checks.check(clusters <= 2, "first writes of the burst in %u clusters, expected one or two", clusters);
    b.checks.note("round %u: first writes of %zu DELETEs in %u clusters over %llu cycles", round, cycles.size(),
                  clusters, static_cast<unsigned long long>(cycles.empty() ? 0 : cycles.back() - cycles.front()));
    for (const Route& route : victims) u.lookup(route.tenant, route.family, swl::random_key_under(route, u.rng), "after the burst");
  }
  u.finish();
}

// DELETE and re-ADD while a group drains, under lookups of every route
// involved: DELETE B and DELETE C share a flip, ADD D into C's bucket waits
// on C's lock, then DELETE A and ADD A again with a new next hop, which waits
// on A's lock. Every result is checked against the model.
void test_update_delete_readd(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 4, u.rng);
  std::vector<Route> routes = routes_apart(u, 0, 3);
  u.take_tables();
  measure_memory(b);
  if (routes.size() < 3) return;

  for (unsigned round = 0; round < 4; round++) {
    const Route a = routes[0];
    const Route bb = routes[1];
    const Route c = routes[2];
    std::vector<Route> fill = u.routes_for_bucket(0, c.family, u.primary(c), 1);
    if (fill.empty() || nested(fill[0], a) || nested(fill[0], bb)) continue;
    const Route d = fill[0];
    Route again = a;
    again.nexthop = (a.nexthop + 1 + round) & 0xFFFFFF;

    b.memory.options.latency_min = 300;
    b.memory.options.latency_max = 300;
    look_under(u, {a, bb, c, d});
    b.env.run(400);
    size_t before = u.received.size();
    u.send(u.remove(bb));
    u.send(u.remove(c));
    u.send(u.add(d));
    u.send(u.remove(a));
    u.send(u.add(again));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    measure_memory(b);
    u.drain();
    const char* names[] = {"DELETE B", "DELETE C", "ADD D", "DELETE A", "ADD A again"};
    for (size_t i = 0; i < 5 && before + i < u.received.size(); i++) {
      u.expect(u.received[before + i], UpdateStatus::Ok, UpdateStep::None, names[i]);
    }
    u.lookup(0, again.family, swl::random_key_under(again, u.rng), "A after its re-ADD");
    u.lookup(0, d.family, swl::random_key_under(d, u.rng), "D after its ADD");

    // Put B and C back and take D out for the next round
    u.run(u.add(bb));
    u.run(u.add(c));
    u.run(u.remove(d));
    routes[0] = again;
  }
  u.finish();
}

// An EPOCH_SWITCH of tenant 0 between DELETEs: DELETE P and DELETE Q share a
// flip, the switch waits for them to retire, and DELETE R and DELETE S wait
// for the switch's answer and share a flip of their own. Lookups under all
// four run throughout, and the switch goes both ways over the rounds.
void test_update_delete_group_epoch(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16, 8}, {64, 48, 32}, 3, 6);
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  std::vector<Route> routes = routes_apart(u, 0, 4);
  u.take_tables();
  measure_memory(b);
  if (routes.size() < 4) return;

  for (unsigned round = 0; round < 4; round++) {
    look_under(u, routes);
    b.env.run(400);
    size_t before = u.received.size();
    u.send(u.remove(routes[0]));
    u.send(u.remove(routes[1]));
    u.send(u.software->epoch_switch(0));
    u.send(u.remove(routes[2]));
    u.send(u.remove(routes[3]));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    u.drain();
    const char* names[] = {"DELETE P", "DELETE Q", "EPOCH_SWITCH", "DELETE R", "DELETE S"};
    for (size_t i = 0; i < 5 && before + i < u.received.size(); i++) {
      u.expect(u.received[before + i], UpdateStatus::Ok, std::nullopt, names[i]);
    }
    for (const Route& route : routes) u.run(u.add(route));
  }
  u.finish();
}

// Two tenants replace a route at once: each holds W and Y of one key, with
// W the shortest and Y the middle one of three IPv4 lengths, and the commands
// ADD X0, ADD X1, DELETE Y0, DELETE Y1, DELETE W0 and DELETE W1 go in back
// to back with write responses held for 300 cycles, while lookups under X0
// and X1 run every cycle. Each tenant's DELETEs share a flip after its own
// ADD, and no result under X may be W, the default or a miss.
void test_update_delete_group_tenants(Bench& b) {
  Updates u(b);
  swl::Config config = swl::random_config(b.build, u.rng(), update_options(b, 6));
  for (unsigned t = 0; t < 2; t++) {
    for (unsigned bank = 0; bank < 2; bank++) {
      config.tenant[t].bank[bank].family[0].default_valid = true;
      config.tenant[t].bank[bank].family[0].default_nexthop = 0xDE0 + t;
    }
  }
  u.start(config);
  add_initial_routes(b, 4, u.rng);
  u.take_tables();
  measure_memory(b);
  std::vector<unsigned> lengths[2] = {three_lengths(b.config, 0), three_lengths(b.config, 1)};
  if (!b.checks.check(lengths[0].size() == 3 && lengths[1].size() == 3, "three IPv4 lengths in tenants 0 and 1")) {
    return;
  }

  unsigned wrong = 0;
  uint32_t w_nexthop[2] = {0, 0};
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant > 1 || result.family != 0) return;
    if (result.status != swl::Status::Hit || (w_nexthop[result.tenant] && result.nexthop == w_nexthop[result.tenant])) {
      wrong++;
    }
  };
  for (unsigned round = 0; round < 4; round++) {
    Route w[2], y[2], x[2];
    for (unsigned t = 0; t < 2; t++) {
      Key key = swl::random_key(0, u.rng);
      w[t] = Route{t, 0, key.masked(lengths[t][0]), lengths[t][0], static_cast<uint32_t>(0x300000 + 16 * round + t)};
      y[t] = Route{t, 0, key.masked(lengths[t][1]), lengths[t][1], static_cast<uint32_t>(0x100000 + 16 * round + t)};
      x[t] = Route{t, 0, key.masked(lengths[t][2]), lengths[t][2], static_cast<uint32_t>(0x200000 + 16 * round + t)};
      for (const Route& route : {w[t], y[t]}) {
        auto response = u.run(u.add(route));
        if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "initial route");
      }
      w_nexthop[t] = w[t].nexthop;
    }

    look_under(u, {x[0], x[1]});
    u.writes.options.latency_min = 300;
    u.writes.options.latency_max = 300;
    size_t before = u.received.size();
    u.send(u.add(x[0]));
    u.send(u.add(x[1]));
    u.send(u.remove(y[0]));
    u.send(u.remove(y[1]));
    u.send(u.remove(w[0]));
    u.send(u.remove(w[1]));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    u.writes.options.latency_min = 20;
    u.writes.options.latency_max = 120;
    u.drain();
    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "replacement in two tenants");
    }
    w_nexthop[0] = w_nexthop[1] = 0;
    for (unsigned t = 0; t < 2; t++) u.run(u.remove(x[t]));
  }
  b.checks.check(wrong == 0, "%u lookups under X got W, the default or no route", wrong);
  u.finish();
}

// The nested pair: Y = K/16 and X = K/24 on different buckets with their
// filter bits set, DELETE Y then DELETE X back to back, with every read of
// Y's bucket taking 2,000 cycles and lookups under X every cycle. X waits for
// Y's last write response before it reads, so no lookup may return Y. In the
// reverse order (DELETE X, then DELETE Y) Y is a state in command order and
// may be returned.
void test_update_delete_nested_pair(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16}, {64, 48}, 2, 4);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  u.take_tables();
  measure_memory(b);

  unsigned y_results = 0;
  unsigned y_results_reverse = 0;
  bool reverse = false;
  uint32_t y_nexthop = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant != 0 || result.family != 0 || result.status != swl::Status::Hit) return;
    if (y_nexthop && result.nexthop == y_nexthop) (reverse ? y_results_reverse : y_results)++;
  };
  for (unsigned round = 0; round < 6; round++) {
    reverse = round % 2 == 1;
    Key key = swl::random_key(0, u.rng);
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    if (u.primary(x) == u.primary(y)) continue;
    for (const Route& route : {y, x}) {
      auto response = u.run(u.add(route));
      if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "initial route");
    }
    y_nexthop = y.nexthop;

    b.memory.latency_override[u.primary(y) << 6] = 2000;
    look_under(u, {x});
    b.env.run(300);
    size_t before = u.received.size();
    if (reverse) {
      u.send(u.remove(x));
      u.send(u.remove(y));
    } else {
      u.send(u.remove(y));
      u.send(u.remove(x));
    }
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    u.drain();
    b.memory.latency_override.clear();
    y_nexthop = 0;
    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "DELETE of the nested pair");
    }
  }
  b.checks.check(y_results == 0, "%u lookups under X returned Y after DELETE Y and DELETE X", y_results);
  b.checks.note("%u lookups returned Y with DELETE X first, which is allowed", y_results_reverse);
  u.finish();
}

// Commands of a tenant of T or above between DELETEs of one tenant, small
// build: DELETE P (tenant 2), ADD of tenant 6, DELETE R (tenant 2), DELETE of
// tenant 15 and ADD of tenant 1. The bad tenants fail the check, join no
// tenant's order and count in no barrier, so P and R share a flip, and every
// command retires with the status the model gives it. With 16 tenants every
// tenant number is valid, so the large build sends tenants 6 and 15 as they
// are.
void test_update_bad_tenant_in_group(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 4, u.rng);
  std::vector<Route> group = routes_apart(u, 2 % b.tenants(), 2);
  std::vector<Route> others = routes_apart(u, 1, 1);
  u.take_tables();
  measure_memory(b);
  if (group.size() < 2 || others.empty()) return;

  std::vector<Route> watched = group;
  watched.push_back(others[0]);
  for (unsigned round = 0; round < 3; round++) {
    look_under(u, watched);
    b.env.run(400);
    size_t before = u.received.size();
    Route stray = others[0];
    stray.nexthop = (stray.nexthop + 1) & 0xFFFFFF;
    UpdateCommand add_six = u.add(stray);
    add_six.tenant = 6;
    UpdateCommand delete_fifteen = u.remove(others[0]);
    delete_fifteen.tenant = 15;
    u.send(u.remove(group[0]));
    u.send(add_six);
    u.send(u.remove(group[1]));
    u.send(delete_fifteen);
    u.send(u.add(stray));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    u.drain();
    if (u.received.size() >= before + 5) {
      u.expect(u.received[before], UpdateStatus::Ok, UpdateStep::None, "DELETE P");
      u.expect(u.received[before + 2], UpdateStatus::Ok, UpdateStep::None, "DELETE R");
      u.expect(u.received[before + 4], UpdateStatus::Ok, UpdateStep::None, "ADD of tenant 1");
      if (b.tenants() < 16) {
        u.expect(u.received[before + 1], UpdateStatus::Opcode, UpdateStep::Check, "ADD of tenant 6");
        u.expect(u.received[before + 3], UpdateStatus::Opcode, UpdateStep::Check, "DELETE of tenant 15");
      }
    }
    others[0] = stray;
    for (const Route& route : group) u.run(u.add(route));
  }
  u.finish();
}

// Spare with unused entries: tenant 0, IPv6 lengths with /0, the /0 bucket
// full and unlinked. ADD W with a spare S must leave entry 1 of S with the
// unused length; then the /0 route goes into entry 1 of S while torn
// lookups run. No lookup may get /0 with next hop 0.
void test_update_spare_unused(Bench& b) {
  Updates u(b);
  u.start(lengths_config(b, u.rng, {32, 24, 16}, {64, 48, 32, 0}, b.params.budget_max, 4));
  u.take_tables();
  b.memory.options.latency_min = 100;
  b.memory.options.latency_max = 200;
  u.writes.options.latency_min = 2;
  u.writes.options.latency_max = 20;

  Route zero{0, 1, Key{}, 0, 0x5A5A5A};
  const uint64_t bucket = u.primary(zero);
  std::vector<Route> fill;
  for (const Route& route : u.routes_for_bucket(0, 1, bucket, 8)) {
    if (route.length != 0) fill.push_back(route);
  }
  if (!b.checks.check(fill.size() >= 3, "too few routes for the /0 bucket")) return;
  const uint8_t valid = swl::get_header(u.model->memory().read(bucket << 6)).entry_valid;
  size_t next = 0;
  for (unsigned index = 0; index < 2; index++) {
    if (!((valid >> index) & 1)) u.run(u.add(fill[next++]));
  }
  UpdateCommand add_w = u.add(fill[next]);
  auto response = u.run(add_w);
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD W with a spare");
  b.checks.check(add_w.spare_valid, "no spare for the full /0 bucket");
  const uint64_t spare = add_w.spare_bucket << 6;
  swl::Bucket written = u.memory.read(spare);
  b.checks.check(swl::get_header(written).entry_valid == 1 && !swl::get_header(written).overflow_valid,
                 "spare header 0x%02x", written[0]);
  b.checks.check(written[swl::entry_offset(1, 1) + 16] == swl::kLenUnused, "spare entry 1 length %u, expected 255",
                 written[swl::entry_offset(1, 1) + 16]);

  // The /0 route under torn reads of the spare
  tear_reads(b, spare);
  b.lookups.gap = 0.3;
  for (unsigned i = 0; i < 20; i++) b.send(u.request(0, 1, swl::random_key(1, u.rng)));
  u.send(u.add(zero));
  for (unsigned i = 0; i < 200; i++) b.send(u.request(0, 1, swl::random_key(1, u.rng)));
  u.drain();
  if (!u.received.empty()) u.expect(u.received.back(), UpdateStatus::Ok, UpdateStep::None, "ADD /0");
  b.checks.check(entry_index(u, zero) == 1, "/0 route in entry %d of its bucket, expected 1 of the spare",
                 entry_index(u, zero));
  b.memory.plan_halves = nullptr;
  u.finish();
}

// An entry that was never written (all zero) is not free: ADD without a
// spare into a bucket with entry 0 valid and entry 1 zero is refused as full
// and writes nothing. With the unused length in entry 1 it succeeds.
void test_update_unwritten_entry(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 1, u.rng);
  u.take_tables();

  const swl::FamilyConfig& fc = b.config.tenant[1].bank[0].family[1];
  uint64_t bucket = fc.table_base >> 6;
  while (swl::get_header(u.model->memory().read(bucket << 6)).entry_valid != 0) bucket++;
  std::vector<Route> routes = u.routes_for_bucket(1, 1, bucket, 3);
  if (routes.size() < 3) return;
  auto response = u.run(u.add(routes[0]));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "entry 0");

  // Entry 1 zero in the memory and the model
  const unsigned offset = swl::entry_offset(1, 1);
  for (swl::MemoryImage* image : {&u.memory, &u.model->memory()}) {
    swl::Bucket& data = image->at(bucket << 6);
    std::fill(data.begin() + offset, data.begin() + offset + 24, 0);
  }
  uint64_t writes_before = u.writes.writes;
  UpdateCommand command = u.add(routes[1]);
  command.spare_valid = false;
  response = u.run(command);
  if (response) u.expect(*response, UpdateStatus::Full, std::nullopt, "ADD into a never-written entry");
  b.checks.check(u.writes.writes == writes_before, "%llu writes for a refused ADD",
                 static_cast<unsigned long long>(u.writes.writes - writes_before));
  u.lookup(1, 1, swl::random_key_under(routes[1], u.rng), "route refused as full");

  // Unused length: free
  for (swl::MemoryImage* image : {&u.memory, &u.model->memory()}) image->at(bucket << 6)[offset + 16] = swl::kLenUnused;
  command = u.add(routes[2]);
  command.spare_valid = false;
  response = u.run(command);
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD into an entry with the unused length");
  b.checks.check(entry_index(u, routes[2]) == 1, "route in entry %d, expected 1", entry_index(u, routes[2]));
  u.lookup(1, 1, swl::random_key_under(routes[2], u.rng), "route in entry 1");
  u.finish();
}

// A DELETE whose length write gets SLVERR: the valid bit is clear but the
// entry keeps its length, so it is not free. A later ADD into the bucket is
// refused as full, and torn lookups of the deleted key never find it.
void test_update_length_write_error(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 1, u.rng);
  u.take_tables();
  b.memory.options.latency_min = 100;
  b.memory.options.latency_max = 200;

  const swl::FamilyConfig& fc = b.config.tenant[2 % b.tenants()].bank[0].family[1];
  const unsigned tenant = 2 % b.tenants();
  uint64_t bucket = fc.table_base >> 6;
  while (swl::get_header(u.model->memory().read(bucket << 6)).entry_valid != 0) bucket++;
  std::vector<Route> routes = u.routes_for_bucket(tenant, 1, bucket, 3);
  if (routes.size() < 3) return;
  const Route& o = routes[0];
  const Route& x = routes[1];
  u.run(u.add(o));
  u.run(u.add(x));
  b.checks.check(entry_index(u, x) == 1, "X in entry %d, expected 1", entry_index(u, x));

  // Second write of the DELETE fails
  uint64_t failing = u.writes.writes + 1;
  u.writes.fail = [&failing](const WriteRecord& record) { return record.number == failing; };
  UpdateCommand remove = u.remove(x);
  UpdateContext context;
  context.failing_write = 1;
  auto response = u.run(remove, context);
  u.writes.fail = nullptr;
  if (response) u.expect(*response, UpdateStatus::WriteResp, UpdateStep::LengthWrite, "DELETE X, length write fails");

  tear_reads(b, bucket << 6);
  for (unsigned i = 0; i < 60; i++) b.send(u.request(tenant, 1, swl::random_key_under(x, u.rng)));
  UpdateCommand add = u.add(routes[2]);
  add.spare_valid = false;
  u.send(add);
  u.drain();
  if (!u.received.empty()) u.expect(u.received.back(), UpdateStatus::Full, std::nullopt, "ADD after the failed DELETE");
  b.memory.plan_halves = nullptr;
  u.lookup(tenant, 1, swl::random_key_under(x, u.rng), "deleted key");
  u.finish();
}

// Two ADDs of one key with different next hops in consecutive cycles on one
// bucket: the second command reads the bucket only after the first's last
// write response, and the bucket ends with one entry carrying the second
// next hop
void test_update_same_bucket(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng);
  u.take_tables();
  b.memory.options.latency_min = 4;
  b.memory.options.latency_max = 12;
  u.writes.options.latency_min = 4;
  u.writes.options.latency_max = 60;

  // Reads of the bucket counted against the first command's write responses
  uint64_t watched = 0;
  size_t first_writes = 0;
  size_t first_responses = 0;
  unsigned reads = 0;
  uint64_t early_reads = 0;
  std::set<uint64_t> first_addresses;
  u.writes.on_response = [&](const WriteRecord& record) {
    if (first_addresses.count(record.address)) first_responses++;
  };
  b.memory.on_ar = [&, saved = b.memory.on_ar](const ArRecord& record) {
    saved(record);
    if (record.address != watched) return;
    if (++reads >= 2 && first_responses < first_writes) early_reads++;
  };

  for (unsigned round = 0; round < 8; round++) {
    unsigned family = round % 2;
    Route route = swl::random_route(b.config, 0, family, u.rng);
    UpdateCommand first = u.add(route);
    route.nexthop ^= 0x123456;
    UpdateCommand second = u.add(route);
    swl::UpdatePlan plan = u.model->plan(first);
    watched = first.bucket << 6;
    first_writes = plan.writes.size();
    first_responses = 0;
    reads = 0;
    first_addresses.clear();
    for (const swl::BucketWrite& write : plan.writes) first_addresses.insert(write.address);
    u.send(first);
    u.send(second);
    u.wait_responses();
    watched = 0;
    if (u.received.size() >= 2) {
      u.expect(u.received[u.received.size() - 2], UpdateStatus::Ok, UpdateStep::None, "first ADD");
      u.expect(u.received.back(), UpdateStatus::Ok, UpdateStep::None, "second ADD of the same key");
    }
    u.lookup(0, family, swl::random_key_under(route, u.rng), "key added twice");
  }
  b.checks.check(early_reads == 0, "%llu bucket reads of the second command before the first command's writes "
                 "were answered", static_cast<unsigned long long>(early_reads));
  u.finish();
}

// A slow head: the first ADD's bucket read takes 2,000 cycles while 5U fast
// commands follow, more than the retirement queue of 4U entries holds.
// Command TREADY must drop while the engine is full, and
// every response comes in order once the read returns.
void test_update_slow_head(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 6, u.rng);
  u.take_tables();
  std::vector<Route> live = b.tables->routes();
  b.memory.options.latency_min = 4;
  b.memory.options.latency_max = 20;
  u.writes.options.latency_min = 4;
  u.writes.options.latency_max = 20;
  b.env.watchdog = 40000;

  for (unsigned round = 0; round < 2; round++) {
    Route slow = swl::random_route(b.config, 1, round, u.rng);
    b.memory.latency_override[u.primary(slow) << 6] = 2000;
    u.send(u.add(slow));
    const unsigned count = 5 * b.params.update_contexts;
    for (unsigned i = 0; i < count; i++) {
      unsigned kind = i % 8;
      if (kind == 0) {
        UpdateCommand bad = u.software->epoch_switch(2);
        bad.op = 7;
        u.send(bad);
      } else if (kind < 3) {
        const Route& route = live[u.rng() % live.size()];
        unsigned slot = 0;
        unsigned word = 0;
        uint64_t mask = 0;
        if (u.software->filter_position(route, 0, slot, word, mask)) {
          u.send(u.software->filter_write(route.tenant, route.family, slot, word, u.model->filters().word(slot, word)));
        }
      } else {
        Route route = swl::random_route(b.config, 2 + (i % 2), i % 2, u.rng);
        if (u.primary(route) == u.primary(slow)) continue;
        live.push_back(route);
        u.send(u.add(route));
      }
    }
    uint64_t blocked = 0;
    u.on_tick = [&] {
      if (u.driver.queued() && !b.env.pins().update_ready) blocked++;
    };
    u.wait_responses(200000);
    u.on_tick = nullptr;
    b.memory.latency_override.clear();
    b.checks.check(blocked > 0, "command TREADY never dropped behind a slow head");
    b.checks.note("command TREADY low for %llu cycles behind the slow head", static_cast<unsigned long long>(blocked));
  }
  u.finish();
}

// ADD and DELETE pairs of one tenant while its lookups run with random gaps
// and then stop: every DELETE answers within 2,000 cycles of the last result
void test_update_fence_liveness(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 8, u.rng);
  u.take_tables();
  b.memory.options.latency_min = 10;
  b.memory.options.latency_max = 40;
  u.writes.options.latency_min = 10;
  u.writes.options.latency_max = 40;
  const unsigned tenant = 1;
  std::vector<Route> mine;
  for (const Route& route : b.tables->routes()) {
    if (route.tenant == tenant) mine.push_back(route);
  }

  for (unsigned round = 0; round < 6; round++) {
    uint64_t stop = b.env.cycle() + b.env.range(2000, 8000);
    u.on_tick = [&] {
      if (b.env.cycle() < stop && b.lookups.queued() < 2 && b.env.uniform() < 0.2) {
        b.send(lookup_near(u, mine, 0));
      }
      if (b.env.cycle() < stop && u.driver.queued() < 2 && b.env.uniform() < 0.01) {
        Route route = swl::random_route(b.config, tenant, u.rng() % 2, u.rng);
        mine.push_back(route);
        u.send(u.add(route));
        Route old = mine[u.rng() % mine.size()];
        mine.erase(std::find_if(mine.begin(), mine.end(), [&](const Route& r) {
          return r.family == old.family && r.length == old.length && r.prefix == old.prefix;
        }));
        u.send(u.remove(old));
      }
    };
    b.env.wait_until([&] { return b.env.cycle() >= stop; }, 20000, "lookup phase");
    u.on_tick = nullptr;
    b.env.wait_until([&] { return b.lookups.idle() && u.board->pending_lookups() == 0; }, 100000, "last result");
    uint64_t last_result = b.env.cycle();
    bool answered = b.env.wait_until([&] { return u.driver.idle() && u.board->pending_updates() == 0; }, 2000,
                                     "DELETE responses after the last result");
    b.checks.check(answered, "commands still waiting %llu cycles after the last result",
                   static_cast<unsigned long long>(b.env.cycle() - last_result));
    if (!answered) break;
  }
  u.finish();
}

// Reset with commands, bucket writes and lookups in flight, then fresh tables
// and a second run of commands and lookups
void test_update_reset(Bench& b) {
  Updates u(b);
  for (unsigned run = 0; run < 2; run++) {
    u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
    add_initial_routes(b, 8, u.rng);
    u.take_tables();
    std::vector<Route> live = b.tables->routes();
    stress_memory(b);
    stress_writes(u);
    b.lookups.gap = 0.3;
    for (unsigned i = 0; i < 200; i++) u.send(random_update(u, live));
    for (unsigned i = 0; i < 1500; i++) b.send(lookup_near(u, live));
    if (run == 0) {
      // Reset once writes are on their way
      uint64_t writes_before = u.writes.writes;
      b.env.wait_until([&] { return u.writes.writes >= writes_before + 40 && u.writes.outstanding() > 0; }, 200000,
                       "bucket writes in flight");
      b.checks.note("reset with %zu commands answered, %zu writes and %zu reads outstanding", u.received.size(),
                    u.writes.outstanding(), b.memory.outstanding());
      continue;
    }
    u.finish();
  }
}

// Switches of random tenants between two banks that differ in their default
// routes, beside ADD and DELETE streams and lookups that often miss, so that
// every miss shows the bank it was stamped with. A switch may meet the drain
// of the tenant's previous one.
void test_update_epoch_random(Bench& b) {
  Updates u(b);
  swl::Config config = swl::random_config(b.build, u.rng(), update_options(b, 4));
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned bank = 0; bank < 2; bank++) {
      for (unsigned f = 0; f < 2; f++) {
        swl::FamilyConfig& fc = config.tenant[t].bank[bank].family[f];
        fc.default_valid = true;
        fc.default_nexthop = 0x100000 * (bank + 1) + 0x100 * t + f;
      }
    }
  }
  u.start(config);
  add_initial_routes(b, 8, u.rng);
  u.take_tables();
  std::vector<Route> live = b.tables->routes();
  stress_memory(b);
  stress_writes(u);
  b.lookups.gap = 0.2;
  u.driver.gap = 0.5;

  UpdateContext either;
  either.drain_busy = -1;
  const unsigned commands = b.build == swl::Build::Large ? 400 : 250;
  unsigned switches = 0;
  for (unsigned i = 0; i < commands; i++) {
    if (u.rng() % 5 == 0) {
      u.send(u.software->epoch_switch(u.rng() % b.tenants()), either);
      switches++;
    } else {
      u.send(random_update(u, live));
    }
    for (unsigned j = 0; j < 12; j++) {
      LookupRequest request = lookup_near(u, live);
      if (u.rng() % 2) request.key = swl::random_key(request.family, u.rng);
      b.send(request);
    }
  }
  b.env.wait_until([&] { return b.lookups.idle() && u.driver.idle(); }, 4000000, "traffic accepted");
  u.finish();

  unsigned refused = 0;
  for (size_t i = 0; i < u.received.size() && i < u.sent.size(); i++) {
    if (u.sent[i].op == static_cast<unsigned>(UpdateOp::EpochSwitch) &&
        u.received[i].status == UpdateStatus::DrainBusy) {
      refused++;
    }
  }
  b.checks.note("%u switches, %u refused as drain busy", switches, refused);
  b.checks.check(switches > refused, "every switch was refused");
}

// A DELETE of one tenant behind a slow ADD of another: the ADD's bucket read
// takes 2,000 cycles, and the DELETE, whose tenant has no lookup in flight,
// makes its writes before that read returns. Responses stay in order.
void test_update_delete_other_tenant(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 6, u.rng);
  u.take_tables();
  b.memory.options.latency_min = 20;
  b.memory.options.latency_max = 60;
  u.writes.options.latency_min = 20;
  u.writes.options.latency_max = 60;
  b.env.watchdog = 40000;
  const unsigned slow_tenant = 1;
  const unsigned delete_tenant = 2 % b.tenants();

  for (unsigned round = 0; round < 4; round++) {
    const unsigned family = round % 2;
    Route slow = swl::random_route(b.config, slow_tenant, family, u.rng);
    const uint64_t slow_address = u.primary(slow) << 6;
    std::vector<Route> victims;
    for (const Route& route : b.tables->routes()) {
      if (route.tenant == delete_tenant && route.family == family &&
          u.model->route(delete_tenant, family, route.length, route.prefix)) {
        victims.push_back(route);
      }
    }
    if (!b.checks.check(!victims.empty(), "no route of tenant %u to delete", delete_tenant)) break;
    const Route victim = victims[u.rng() % victims.size()];
    const uint64_t victim_address = u.primary(victim) << 6;

    uint64_t slow_return = 0;
    uint64_t victim_write = 0;
    b.memory.latency_override[slow_address] = 2000;
    b.memory.on_beat = [&](unsigned, uint64_t address, bool last, uint64_t cycle) {
      if (address == slow_address && last && !slow_return) slow_return = cycle;
    };
    u.writes.on_write = [&, window_check = u.writes.on_write](const WriteRecord& record) {
      window_check(record);
      if (record.address == victim_address && !victim_write) victim_write = record.cycle;
    };
    u.send(u.add(slow));
    u.send(u.remove(victim));
    u.wait_responses(100000);
    b.memory.latency_override.clear();
    b.checks.check(victim_write && slow_return && victim_write < slow_return,
                   "tenant %u's DELETE wrote at cycle %llu, after tenant %u's slow read returned at %llu",
                   delete_tenant, static_cast<unsigned long long>(victim_write), slow_tenant,
                   static_cast<unsigned long long>(slow_return));
    if (u.received.size() >= 2) {
      u.expect(u.received[u.received.size() - 2], UpdateStatus::Ok, UpdateStep::None, "slow ADD");
      u.expect(u.received.back(), UpdateStatus::Ok, UpdateStep::None, "DELETE of another tenant");
    }
    u.lookup(delete_tenant, family, swl::random_key_under(victim, u.rng), "deleted route");
  }
  b.memory.on_beat = nullptr;
  u.finish();
}

namespace {

// Regions of half the usual size, each followed by a free gap of its size
swl::Config spaced_config(Bench& b, std::mt19937_64& rng) {
  swl::Config config = swl::random_config(b.build, rng(), update_options(b, 4));
  const unsigned log2 = config.tenant[0].bank[0].family[0].region_log2 - 1;
  for (unsigned t = 0; t < b.tenants(); t++) {
    for (unsigned bank = 0; bank < 2; bank++) {
      for (unsigned f = 0; f < 2; f++) {
        swl::FamilyConfig& fc = config.tenant[t].bank[bank].family[f];
        fc.region_log2 = log2;
        fc.region_base = (4 * t + 2 * f) << log2;
      }
    }
  }
  return config;
}

void set_region(Bench& b, unsigned tenant, unsigned bank, unsigned family, uint32_t base, uint32_t log2,
                const std::string& what) {
  swl::FamilyConfig& fc = b.config.tenant[tenant].bank[bank].family[family];
  fc.region_base = base;
  fc.region_log2 = log2;
  b.write(swl::reg::family(tenant, bank, family, swl::reg::kRegion), base | (log2 << 16), false, what);
}

void set_enable(Bench& b, unsigned tenant, bool enable, const std::string& what) {
  b.config.tenant[tenant].enable = enable;
  b.write(swl::reg::tenant(tenant, swl::reg::kTenantCtrl), (enable ? 1u : 0u) | (b.config.tenant[tenant].active_bank << 1),
          false, what);
}

// CHECK_STATUS read back against the model's record of refused switches
void expect_check_status(Updates& u, uint32_t want, const std::string& what) {
  Bench& b = u.b;
  b.checks.check(u.model->check_status() == want, "model CHECK_STATUS after %s: %s, expected %s", what.c_str(),
                 swl::check_status_string(u.model->check_status()).c_str(), swl::check_status_string(want).c_str());
  const uint32_t got = b.read(swl::reg::kCheckStatus, {}, false, "CHECK_STATUS");
  b.checks.check(got == want, "CHECK_STATUS after %s: %s, expected %s", what.c_str(),
                 swl::check_status_string(got).c_str(), swl::check_status_string(want).c_str());
}

bool wait_drain(Updates& u, unsigned tenant) {
  for (unsigned i = 0; i < 4000; i++) {
    if (!((u.b.read(swl::reg::kDrainBusy) >> tenant) & 1)) return true;
    u.b.env.run(16);
  }
  u.b.checks.fail("drain of tenant %u never ended", tenant);
  return false;
}

// Lookups near the live routes of the listed tenants
void lookups_of(Updates& u, const std::vector<Route>& live, const std::vector<unsigned>& tenants, unsigned count) {
  std::vector<Route> routes;
  for (const Route& route : live) {
    if (std::find(tenants.begin(), tenants.end(), route.tenant) != tenants.end()) routes.push_back(route);
  }
  for (unsigned i = 0; i < count && !routes.empty(); i++) {
    const Route& route = routes[u.rng() % routes.size()];
    const Key key = u.rng() % 4 ? swl::random_key_under(route, u.rng) : swl::random_key(route.family, u.rng);
    u.b.send(u.request(route.tenant, route.family, key));
  }
}

}  // namespace

// Epoch switches of tenant 1 refused by the isolation checks: a shadow
// region on the first or last word of the active region of the other
// family, or of a region that another tenant claims through its active bank
// or through the old bank of its drain. Each refusal is read back from
// CHECK_STATUS, and each case made disjoint is accepted. Then window writes
// while a command of the tenant is in flight, and ADD and DELETE of a
// disabled tenant.
void test_isolation_switch(Bench& b) {
  Updates u(b);
  u.start(spaced_config(b, u.rng));
  add_initial_routes(b, 8, u.rng);
  u.take_tables();
  stress_memory(b);
  std::vector<Route> live = b.tables->routes();
  const unsigned t = 1;
  const unsigned log2 = b.config.tenant[0].bank[0].family[0].region_log2;
  const uint32_t size = 1u << log2;
  auto unit = [&](unsigned index) { return index << log2; };
  const std::vector<unsigned> bystanders = {2};
  unsigned refused = 0;
  unsigned accepted = 0;

  auto try_switch = [&](bool accept, uint32_t bits, unsigned other, const std::string& what,
                        const UpdateContext& context = {}) {
    lookups_of(u, live, bystanders, 40);
    auto response = u.run(u.software->epoch_switch(t), context);
    if (!response) return;
    if (accept) {
      accepted++;
      u.expect(*response, UpdateStatus::Ok, UpdateStep::None, what.c_str());
      wait_drain(u, t);
    } else {
      refused++;
      u.expect(*response, UpdateStatus::Config, UpdateStep::Switch, what.c_str());
      expect_check_status(u, bits | swl::kCheckSwitch | (t << 16) | (other << 24), what);
    }
  };

  // The shadow IPv6 region moves to the gap after the IPv4 region, so that
  // a one-word IPv4 region can sit on the active IPv6 region alone
  const unsigned shadow = 1;
  set_region(b, t, shadow, 1, unit(4 * t + 1), log2, "shadow IPv6 region in the gap");
  const uint32_t v6_first = unit(4 * t + 2);
  const uint32_t v6_last = v6_first + size - 1;
  set_region(b, t, shadow, 0, v6_first, 0, "shadow IPv4 word on the first active IPv6 word");
  try_switch(false, swl::kCheckCrossFamily, 0, "shadow IPv4 word on the first active IPv6 word");
  set_region(b, t, shadow, 0, v6_last, 0, "shadow IPv4 word on the last active IPv6 word");
  try_switch(false, swl::kCheckCrossFamily, 0, "shadow IPv4 word on the last active IPv6 word");
  set_region(b, t, shadow, 0, v6_last + 1, 0, "shadow IPv4 word after the active IPv6 region");
  try_switch(true, 0, 0, "shadow IPv4 word after the active IPv6 region");
  try_switch(true, 0, 0, "switch back to bank 0");

  // The other way round
  const uint32_t v4_last = unit(4 * t) + size - 1;
  set_region(b, t, shadow, 1, v4_last, 0, "shadow IPv6 word on the last active IPv4 word");
  try_switch(false, swl::kCheckCrossFamily, 0, "shadow IPv6 word on the last active IPv4 word");
  set_region(b, t, shadow, 1, unit(4 * t), 0, "shadow IPv6 word on the first active IPv4 word");
  try_switch(false, swl::kCheckCrossFamily, 0, "shadow IPv6 word on the first active IPv4 word");
  set_region(b, t, shadow, 1, unit(4 * t + 1), log2, "shadow IPv6 region back in the gap");
  try_switch(true, 0, 0, "shadow IPv6 region in the gap after the active IPv4 region");
  try_switch(true, 0, 0, "switch back to bank 0");

  // Regions claimed by other tenants' active banks
  for (unsigned other : {0u, 2u}) {
    for (unsigned f = 0; f < 2; f++) {
      const swl::FamilyConfig& fc = b.config.tenant[other].bank[b.config.tenant[other].active_bank].family[f];
      const std::string name = "tenant " + std::to_string(other) + "'s " + (f ? "IPv6" : "IPv4") + " region";
      set_region(b, t, shadow, 0, fc.region_base, 0, "shadow IPv4 word on the first word of " + name);
      try_switch(false, swl::kCheckTenantRegion, other, "shadow IPv4 word on the first word of " + name);
      set_region(b, t, shadow, 0, fc.region_base + size - 1, 0, "shadow IPv4 word on the last word of " + name);
      try_switch(false, swl::kCheckTenantRegion, other, "shadow IPv4 word on the last word of " + name);
    }
  }
  set_region(b, t, shadow, 0, unit(4 * 2 + 3) - 1, 0, "shadow IPv4 word on tenant 2's last IPv6 word");
  set_region(b, t, shadow, 1, 0, 0, "shadow IPv6 word on tenant 0's first IPv4 word");
  try_switch(false, swl::kCheckTenantRegion, 0, "regions of tenants 0 and 2, the lower named");
  set_region(b, t, shadow, 1, unit(4 * t + 1), log2, "shadow IPv6 region back in the gap");

  // A disabled tenant claims nothing
  const unsigned last = b.tenants() - 1;
  u.drain();
  set_enable(b, last, false, "disable the last tenant");
  set_region(b, t, shadow, 0, b.config.tenant[last].bank[0].family[0].region_base, 0,
             "shadow IPv4 word on the disabled tenant's region");
  try_switch(true, 0, 0, "shadow IPv4 word on a disabled tenant's region");
  try_switch(true, 0, 0, "switch back to bank 0");
  set_enable(b, last, true, "last tenant enabled again");

  // The old bank of a busy drain stays claimed: tenant 0 switches to regions
  // in its gaps with every result held, and tenant 1's word on tenant 0's
  // old region is refused until that drain ends
  set_region(b, 0, 1, 0, unit(1), log2, "tenant 0's shadow IPv4 region in its gap");
  set_region(b, 0, 1, 1, unit(3), log2, "tenant 0's shadow IPv6 region in its gap");
  b.results.hold_low = true;
  lookups_of(u, live, {0}, 30);
  b.env.wait_until([&] { return b.lookups.idle(); }, 100000, "held lookups of tenant 0");
  b.env.run(1000);
  auto response = u.run(u.software->epoch_switch(0));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "tenant 0 switches with results held");
  b.read(swl::reg::kDrainBusy, 1u, false, "tenant 0 draining");
  set_region(b, t, shadow, 0, 0, 0, "shadow IPv4 word on tenant 0's old IPv4 region");
  UpdateContext draining;
  draining.draining.assign(b.tenants(), false);
  draining.draining[0] = true;
  try_switch(false, swl::kCheckTenantRegion, 0, "shadow IPv4 word on the old region of tenant 0's drain", draining);
  UpdateContext busy;
  busy.drain_busy = 1;
  response = u.run(u.software->epoch_switch(0), busy);
  if (response) u.expect(*response, UpdateStatus::DrainBusy, UpdateStep::Switch, "tenant 0 switches during its drain");
  expect_check_status(u, swl::kCheckTenantRegion | swl::kCheckSwitch | (t << 16), "a switch refused as drain busy");
  b.results.hold_low = false;
  wait_drain(u, 0);
  try_switch(true, 0, 0, "shadow IPv4 word on tenant 0's old region after its drain");
  try_switch(true, 0, 0, "switch back to bank 0");

  // A tenant's own old bank does not stand in its way: the disabled last
  // tenant switches with its results held and is enabled during its drain
  u.drain();
  set_enable(b, last, false, "disable the last tenant");
  b.results.hold_low = true;
  for (unsigned i = 0; i < 6; i++) b.send(u.request(last, i % 2, swl::random_key(i % 2, u.rng)));
  b.env.wait_until([&] { return b.lookups.idle(); }, 100000, "held lookups of the last tenant");
  b.env.run(200);
  response = u.run(u.software->epoch_switch(last));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "switch of the disabled last tenant");
  b.read(swl::reg::kDrainBusy, 1u << last, false, "the last tenant draining");
  set_enable(b, last, true, "last tenant enabled during its own drain");
  b.results.hold_low = false;
  wait_drain(u, last);

  // Window writes while a command of the tenant is in flight
  u.drain();
  u.writes.hold_bvalid = true;
  Route route = swl::random_route(b.config, t, 0, u.rng);
  u.send(u.add(route));
  b.env.wait_until([&] { return u.writes.outstanding() > 0; }, 20000, "the ADD's first write");
  b.write(swl::reg::tenant(t, swl::reg::kTenantCtrl), 0, false, "disable tenant 1 with its ADD in flight");
  const uint32_t window_lo = static_cast<uint32_t>(b.config.tenant[t].window_base);
  b.write(swl::reg::tenant(t, swl::reg::kWindowLo), window_lo, true, "WINDOW_LO with a command in flight");
  b.write(swl::reg::tenant(t, swl::reg::kWindowHi), static_cast<uint32_t>(b.config.tenant[t].window_base >> 32), true,
          "WINDOW_HI with a command in flight");
  b.write(swl::reg::tenant(t, swl::reg::kWindowLog2), b.config.tenant[t].window_log2, true,
          "WINDOW_LOG2 with a command in flight");

  // The window stays held while the command is in flight, so the last
  // tenant moved onto it cannot be enabled
  const uint32_t last_hi = static_cast<uint32_t>(b.config.tenant[last].window_base >> 32);
  set_enable(b, last, false, "disable the last tenant");
  b.write(swl::reg::tenant(last, swl::reg::kWindowHi), static_cast<uint32_t>(b.config.tenant[t].window_base >> 32),
          false, "the last tenant's window onto tenant 1's");
  b.config.tenant[last].window_base = b.config.tenant[t].window_base;
  const unsigned last_bank = b.config.tenant[last].active_bank;
  std::vector<bool> commanding(b.tenants(), false);
  commanding[t] = true;
  swl::Config held = b.config;
  held.tenant[t].enable = false;
  const swl::CheckOutcome outcome = swl::enable_checks(held, last, last_bank, {}, commanding);
  b.checks.check(!outcome.passed() && (outcome.status & swl::kCheckTenantWindow) && (outcome.status >> 24) == t,
                 "model: the last tenant on tenant 1's window gives %s",
                 swl::check_status_string(outcome.status).c_str());
  b.write(swl::reg::tenant(last, swl::reg::kTenantCtrl), 1 | (last_bank << 1), true,
          "ENABLE on the window of a command in flight");
  const uint32_t got = b.read(swl::reg::kCheckStatus, {}, false, "CHECK_STATUS");
  b.checks.check(got == outcome.status, "CHECK_STATUS after the last tenant's ENABLE: %s, expected %s",
                 swl::check_status_string(got).c_str(), swl::check_status_string(outcome.status).c_str());
  b.config.tenant[last].window_base = static_cast<uint64_t>(last_hi) << 32;
  b.write(swl::reg::tenant(last, swl::reg::kWindowHi), last_hi, false, "the last tenant's window back");
  set_enable(b, last, true, "last tenant enabled again");
  u.writes.hold_bvalid = false;
  u.wait_responses();
  b.config.tenant[t].enable = false;
  b.env.run(16);
  b.write(swl::reg::tenant(t, swl::reg::kWindowLo), window_lo, false, "WINDOW_LO once the command responded");

  // ADD and DELETE of a disabled tenant, ahead of the length check
  response = u.run(u.add(swl::random_route(b.config, t, 1, u.rng)));
  if (response) u.expect(*response, UpdateStatus::Window, UpdateStep::Check, "ADD of a disabled tenant");
  response = u.run(u.remove(route));
  if (response) u.expect(*response, UpdateStatus::Window, UpdateStep::Check, "DELETE of a disabled tenant");
  UpdateCommand long_add = u.add(swl::random_route(b.config, t, 0, u.rng));
  long_add.length = 40;
  response = u.run(long_add);
  if (response) u.expect(*response, UpdateStatus::Window, UpdateStep::Check, "ADD of a disabled tenant, length 40");
  const swl::FamilyConfig& own = b.config.tenant[t].bank[0].family[0];
  response = u.run(u.software->filter_write(t, 0, 0, own.region_base, u.software->word(0, own.region_base)));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "FILTER_WRITE of a disabled tenant");
  set_enable(b, t, true, "tenant 1 enabled again");
  response = u.run(u.remove(route));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "DELETE once enabled");

  lookups_of(u, live, {0, 1, 2}, 200);
  u.finish();
  b.checks.note("%u switches refused and %u accepted", refused, accepted);
}

// Tenant 1's shadow bank is given an IPv4 region on tenant 0's active IPv4
// region, which the bank writes do not check. From then on a filter word
// there is refused for both tenants, since each lies in a counting region of
// the other. Tenant 0 and then tenant 1 write the same word under tenant 0's
// lookups: tenant 0 must keep its route, and tenant 1's switch to that bank
// must be refused, naming tenant 0.
void test_isolation_filter_words(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 12, u.rng);
  u.take_tables();
  stress_memory(b);
  b.lookups.gap = 0.3;
  std::vector<Route> live = b.tables->routes();
  std::vector<Route> routes;
  for (const Route& route : live) {
    if (route.tenant == 0 && route.family == swl::kFamilyV4) routes.push_back(route);
  }
  if (routes.empty()) {
    b.checks.fail("tenant 0 has no IPv4 route");
    return;
  }
  const Route target = routes[0];
  unsigned slot = 0;
  unsigned word = 0;
  uint64_t mask = 0;
  u.software->filter_position(target, 0, slot, word, mask);

  // Tenant 0's lookups of the route beside the commands
  auto keys = [&](unsigned count) {
    for (unsigned i = 0; i < count; i++) b.send(u.request(0, 0, swl::random_key_under(target, u.rng)));
  };
  keys(200);
  auto response = u.run(u.software->filter_write(0, 0, slot, word, u.software->word(slot, word)));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "tenant 0's word before the overlap");

  const swl::FamilyConfig& region = b.config.tenant[0].bank[0].family[0];
  set_region(b, 1, 1, 0, region.region_base, region.region_log2, "tenant 1's shadow IPv4 region on tenant 0's");
  keys(400);
  u.driver.gap = 0.98;
  const size_t first = u.sent.size();
  u.send(u.software->filter_write(0, 0, slot, word, u.software->word(slot, word)));
  u.send(u.software->filter_write(1, 0, slot, word, 0));
  u.send(u.software->filter_write(1, 1, slot, word, 0));
  UpdateCommand add = u.add(swl::random_route(b.config, 1, 0, u.rng));
  add.filter_valid = true;
  add.filter_bank = slot;
  add.filter_word = word;
  add.filter_data = 0;
  u.send(add);
  u.send(u.software->epoch_switch(1));
  u.wait_responses();
  u.driver.gap = 0.0;
  const char* what[] = {"tenant 0's word in tenant 1's shadow region", "tenant 1's IPv4 word on it",
                        "tenant 1's IPv6 word on it", "tenant 1's ADD with its word on it",
                        "tenant 1's switch to that bank"};
  const UpdateStatus status[] = {UpdateStatus::FilterRegion, UpdateStatus::FilterRegion, UpdateStatus::FilterRegion,
                                 UpdateStatus::FilterRegion, UpdateStatus::Config};
  const UpdateStep step[] = {UpdateStep::Check, UpdateStep::Check, UpdateStep::Check, UpdateStep::Check,
                             UpdateStep::Switch};
  for (size_t i = 0; i < 5 && first + i < u.received.size(); i++) {
    u.expect(u.received[first + i], status[i], step[i], what[i]);
  }
  u.drain();
  expect_check_status(u, swl::kCheckTenantRegion | swl::kCheckSwitch | (1u << 16), "tenant 1's refused switch");

  // Tenant 0 keeps its route
  for (unsigned i = 0; i < 8; i++) {
    const Key key = swl::random_key_under(target, u.rng);
    const swl::Prediction prediction = swl::predict(b.config, u.model->filters(), u.model->memory(),
                                                    u.request(0, 0, key));
    b.checks.check(prediction.result.status == swl::Status::Hit && prediction.result.length >= target.length,
                   "model: key %s of tenant 0 gives %s, expected its route", swl::to_string(key, 0).c_str(),
                   swl::to_string(prediction.result).c_str());
    u.lookup(0, 0, key, "tenant 0 after tenant 1's refused word");
  }
  b.read(swl::reg::tenant(1, swl::reg::kTenantCtrl), 1u, false, "tenant 1 still on bank 0");

  // A disabled tenant's regions still count, until its family has no slot
  u.drain();
  set_enable(b, 0, false, "disable tenant 0");
  response = u.run(u.software->filter_write(1, 0, slot, word, 0));
  if (response) u.expect(*response, UpdateStatus::FilterRegion, UpdateStep::Check, "tenant 1's word, tenant 0 disabled");
  for (unsigned bank = 0; bank < 2; bank++) {
    b.config.tenant[0].bank[bank].family[0].lengths.fill(swl::kLenUnused);
    for (unsigned w = 0; w < b.params.banks / 4; w++) {
      b.write(static_cast<uint16_t>(swl::reg::family(0, bank, 0, swl::reg::kLengths) + 4 * w), 0xFFFFFFFF, false,
              "tenant 0 without IPv4 slots");
    }
  }
  response = u.run(u.software->filter_write(1, 0, slot, word, 0));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "tenant 1's word, tenant 0 without IPv4 slots");
  u.finish();
}

// Tenants 0 and 1 with neighbouring IPv4 filter regions and with tenant 0's IPv4
// table at the top of its window, next to tenant 1's first bucket. Both
// write filter words on the words either side of the boundary and ADD and
// DELETE routes in the buckets either side, under lookups of both. Every
// result must be a route from before or after the commands it overlaps.
void test_isolation_neighbours(Bench& b) {
  Updates u(b);
  swl::Config config = swl::random_config(b.build, u.rng(), update_options(b, 4));
  for (unsigned bank = 0; bank < 2; bank++) {
    swl::BankConfig& bc = config.tenant[0].bank[bank];
    bc.family[0].table_base = config.tenant[1].window_base - (uint64_t{64} << bc.family[0].table_log2);
    std::swap(bc.family[0].region_base, bc.family[1].region_base);
  }
  u.start(config);
  add_initial_routes(b, 16, u.rng, 2);
  u.take_tables();
  stress_memory(b);
  stress_writes(u);
  b.lookups.gap = 0.2;
  b.results.ready_rate = 0.8;
  u.responses.ready_rate = 0.7;
  u.driver.gap = 0.5;

  // Routes in the buckets on either side of the window boundary
  const swl::FamilyConfig& low = b.config.tenant[0].bank[0].family[0];
  const swl::FamilyConfig& high = b.config.tenant[1].bank[0].family[0];
  const uint64_t low_bucket = (b.config.tenant[1].window_base >> 6) - 1;
  const uint64_t high_bucket = high.table_base >> 6;
  std::vector<Route> edge = u.routes_for_bucket(0, 0, low_bucket, 6);
  for (const Route& route : u.routes_for_bucket(1, 0, high_bucket, 6)) edge.push_back(route);
  std::vector<Route> live = b.tables->routes();

  // Words on either side of the boundary between the two IPv4 regions
  const unsigned boundary = high.region_base;
  b.checks.check(low.region_base + (1u << low.region_log2) == boundary, "IPv4 regions of tenants 0 and 1 adjacent");
  std::vector<unsigned> slots;
  for (unsigned slot = 0; slot < b.params.banks; slot++) {
    if (low.lengths[slot] != swl::kLenUnused && high.lengths[slot] != swl::kLenUnused) slots.push_back(slot);
  }

  std::vector<Route> edge_live;
  const unsigned commands = b.build == swl::Build::Large ? 900 : 600;
  for (unsigned i = 0; i < commands; i++) {
    const unsigned pick = u.rng() % 100;
    if (pick < 30 && !slots.empty()) {
      // A filter word of either tenant on its side, now and then with an
      // extra bit, and now and then on the other side
      const unsigned tenant = u.rng() % 2;
      const unsigned slot = slots[u.rng() % slots.size()];
      unsigned word = tenant ? boundary : boundary - 1;
      if (u.rng() % 10 == 0) word = tenant ? boundary - 1 : boundary;
      uint64_t data = u.software->word(slot, word);
      if (u.rng() % 2) data |= uint64_t{1} << (u.rng() % 64);
      u.send(u.software->filter_write(tenant, 0, slot, word, data));
    } else if (pick < 70) {
      // ADD or DELETE in a boundary bucket
      if (!edge.empty() && (edge_live.empty() || u.rng() % 2)) {
        edge_live.push_back(edge.back());
        edge.pop_back();
        u.send(u.add(edge_live.back()));
      } else if (!edge_live.empty()) {
        const size_t index = u.rng() % edge_live.size();
        edge.push_back(edge_live[index]);
        edge_live.erase(edge_live.begin() + static_cast<long>(index));
        u.send(u.remove(edge.back()));
      }
    } else {
      u.send(random_update(u, live, 2));
    }
    if (i % 3 == 0) {
      std::vector<Route> near = edge_live;
      near.insert(near.end(), live.begin(), live.end());
      for (unsigned j = 0; j < 4; j++) b.send(lookup_near(u, near, 2));
    }
  }
  b.env.wait_until([&] { return b.lookups.idle() && u.driver.idle(); }, 4000000, "traffic accepted");
  u.drain();

  // Lookups alone under the routes as the commands left them
  std::vector<Route> near = edge_live;
  near.insert(near.end(), live.begin(), live.end());
  for (unsigned i = 0; i < 600; i++) b.send(lookup_near(u, near, 2));
  u.finish();
  unsigned counts[11] = {};
  for (const UpdateResponse& response : u.received) counts[static_cast<unsigned>(response.status) % 11]++;
  b.checks.note("responses: %u OK, %u filter region, %u not found, %u full, %u other", counts[0], counts[2],
                counts[5], counts[4],
                static_cast<unsigned>(u.received.size()) - counts[0] - counts[2] - counts[5] - counts[4]);
  b.checks.check(counts[2] > 0, "no filter word refused on the other side of the boundary");
}

// Tenant 1 is disabled and its window grown over tenant 0's, so that its
// enabling write is refused. Software repeats that write back to back while
// tenant 0 switches, once to a valid shadow bank and then several times to
// one with budget 0. Every switch must be answered within 4T + 40 cycles of
// its command handshake, with its own status, while lookups go on.
void test_isolation_enable_retry(Bench& b) {
  Updates u(b);
  u.start(spaced_config(b, u.rng));
  add_initial_routes(b, 8, u.rng);
  u.take_tables();
  stress_memory(b);
  std::vector<Route> live = b.tables->routes();
  const unsigned t = 1;
  const unsigned tenants = b.tenants();
  const uint64_t bound = 4 * tenants + 40;
  const uint64_t span = 2000;
  std::vector<unsigned> others;
  for (unsigned other = 0; other < tenants; other++) {
    if (other != t) others.push_back(other);
  }

  // Switch handshakes and responses
  std::vector<uint64_t> accepted_at;
  std::vector<uint64_t> answered_at;
  auto board_accept = u.driver.on_accept;
  u.driver.on_accept = [&, board_accept](const UpdateCommand& command, uint64_t cycle) {
    board_accept(command, cycle);
    if (command.op == static_cast<unsigned>(UpdateOp::EpochSwitch)) accepted_at.push_back(cycle);
  };
  u.on_response = [&](const UpdateResponse&, const UpdateCommand& command) {
    if (command.op == static_cast<unsigned>(UpdateOp::EpochSwitch)) answered_at.push_back(b.env.cycle());
  };
  uint64_t longest_switch = 0;
  auto switch_latency = [&](const std::string& what) {
    if (answered_at.size() != accepted_at.size() || answered_at.empty()) return;
    const uint64_t latency = answered_at.back() - accepted_at.back();
    longest_switch = std::max(longest_switch, latency);
    b.checks.check(latency <= bound, "%s: response %llu cycles after the command, expected at most %llu",
                   what.c_str(), static_cast<unsigned long long>(latency), static_cast<unsigned long long>(bound));
  };

  // Tenant 1 disabled, its window from 0 over tenant 0's and its own
  set_enable(b, t, false, "disable tenant 1");
  swl::TenantConfig& own = b.config.tenant[t];
  own.window_base = 0;
  own.window_log2 = 33;
  b.write(swl::reg::tenant(t, swl::reg::kWindowHi), 0, false, "tenant 1's window from 0");
  b.write(swl::reg::tenant(t, swl::reg::kWindowLog2), 33, false, "tenant 1's window over tenant 0's");
  const swl::CheckOutcome refusal = swl::enable_checks(b.config, t, own.active_bank);
  const uint32_t refused_status = swl::kCheckTenantWindow | (t << swl::kCheckTenantShift);
  b.checks.check(refusal.status == refused_status, "model: tenant 1 over tenant 0's window gives %s, expected %s",
                 swl::check_status_string(refusal.status).c_str(), swl::check_status_string(refused_status).c_str());

  // The refused enabling write, sent again as soon as it is answered
  bool repeating = false;
  uint64_t enabling_writes = 0;
  uint64_t last_refusal = 0;
  ApbOp retry;
  retry.write = true;
  retry.address = swl::reg::tenant(t, swl::reg::kTenantCtrl);
  retry.data = 1 | (own.active_bank << 1);
  retry.expect_error = true;
  retry.what = "tenant 1 enabled over tenant 0's window";
  std::function<void(bool, uint32_t)> again = [&](bool, uint32_t) {
    enabling_writes++;
    last_refusal = b.env.cycle();
    if (!repeating) return;
    ApbOp next = retry;
    next.done = again;
    b.apb.push(next);
  };
  retry.done = again;

  // A reference switch with the APB port idle
  auto response = u.run(u.software->epoch_switch(0));
  if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "tenant 0 switches alone");
  switch_latency("tenant 0 switches alone");
  const uint64_t alone = longest_switch;
  wait_drain(u, 0);

  // Enabling writes for a span of cycles, with switches of tenant 0 sent
  // one after another at random offsets
  auto round = [&](unsigned switches, UpdateStatus status, const std::string& what) {
    const size_t first = u.received.size();
    unsigned sent_switches = 0;
    const uint64_t start = b.env.cycle();
    const uint64_t writes_before = enabling_writes;
    const uint64_t results_before = u.results;
    repeating = true;
    b.apb.push(retry);
    lookups_of(u, live, others, 120);
    b.env.run(200 + u.rng() % (tenants + 4));
    for (unsigned i = 0; i < switches && !b.env.hung; i++) {
      const std::string name = what + ", switch " + std::to_string(i + 1);
      const size_t answered = answered_at.size();
      const size_t accepted = accepted_at.size();
      const uint64_t sent = b.env.cycle();
      u.send(u.software->epoch_switch(0));
      sent_switches++;
      while (answered_at.size() == answered && !b.env.hung) {
        const uint64_t from = accepted_at.size() > accepted ? accepted_at.back() : sent;
        if (b.env.cycle() > from + bound) break;
        b.env.step();
      }
      if (answered_at.size() == answered) {
        b.checks.fail("%s: no response %llu cycles after the command, with %llu enabling writes answered meanwhile",
                      name.c_str(), static_cast<unsigned long long>(b.env.cycle() - sent),
                      static_cast<unsigned long long>(enabling_writes - writes_before));
        break;
      }
      switch_latency(name);
      b.env.run(1 + u.rng() % (2 * tenants + 8));
    }
    while (b.env.cycle() < start + span && !b.env.hung) b.env.step();
    b.checks.check(u.board->pending_lookups() == 0, "%s: %zu lookups outstanding after %llu cycles of enabling writes",
                   what.c_str(), u.board->pending_lookups(), static_cast<unsigned long long>(span));
    b.checks.check(u.results - results_before >= 120, "%s: %llu of 120 lookups completed beside the writes",
                   what.c_str(), static_cast<unsigned long long>(u.results - results_before));
    repeating = false;
    b.apb_wait();

    // A starved switch gets its answer once the writes stop
    u.wait_responses();
    b.checks.check(u.received.size() == first + sent_switches, "%s: %zu responses, expected %u", what.c_str(),
                   u.received.size() - first, sent_switches);
    for (size_t i = first; i < u.received.size(); i++) {
      u.expect(u.received[i], status, status == UpdateStatus::Ok ? UpdateStep::None : UpdateStep::Switch,
               what.c_str());
    }

    // The last refusal names tenant 1's window, unless a starved switch was
    // refused after the writes stopped
    const bool switch_last = !answered_at.empty() && answered_at.back() > last_refusal;
    const uint32_t want = switch_last && status != UpdateStatus::Ok ? u.model->check_status() : refusal.status;
    const uint32_t got = b.read(swl::reg::kCheckStatus, {}, false, "CHECK_STATUS");
    b.checks.check(got == want, "CHECK_STATUS after %s: %s, expected %s", what.c_str(),
                   swl::check_status_string(got).c_str(), swl::check_status_string(want).c_str());
    b.read(swl::reg::tenant(t, swl::reg::kTenantCtrl), retry.data & 2, false, "TENANT_CTRL of tenant 1 after " + what);
    b.checks.note("%s: %llu enabling writes refused in %llu cycles", what.c_str(),
                  static_cast<unsigned long long>(enabling_writes - writes_before),
                  static_cast<unsigned long long>(b.env.cycle() - start));
  };

  round(1, UpdateStatus::Ok, "a valid shadow bank");
  wait_drain(u, 0);

  // A shadow bank that fails its checks, refused at several offsets
  const unsigned shadow = b.config.tenant[0].active_bank ^ 1;
  b.config.tenant[0].bank[shadow].budget = 0;
  write_bank(b, 0, shadow, "tenant 0's shadow bank with budget 0");
  round(8, UpdateStatus::Config, "a shadow bank with budget 0");
  b.read(swl::reg::tenant(0, swl::reg::kTenantCtrl), 1u | ((shadow ^ 1) << 1), false,
         "TENANT_CTRL of tenant 0 after refused switches");

  u.finish();
  b.checks.note("switch answered in %llu cycles alone and in at most %llu beside enabling writes (bound %llu); "
                "PREADY of an enabling write at most in access cycle %u, %u beside a switch",
                static_cast<unsigned long long>(alone), static_cast<unsigned long long>(longest_switch),
                static_cast<unsigned long long>(bound), b.apb.longest_enable_wait, b.apb.longest_enable_wait_switch);
}

namespace {

// A full primary A whose overflow bucket X holds only V, and a full primary
// B, in one tenant and family. W is a route for B and Z one for A.
struct SpareScene {
  uint64_t bucket_a = 0;
  uint64_t bucket_b = 0;
  uint64_t spare = 0;
  Route v, w, z;
  bool ready = false;
};

SpareScene spare_scene(Updates& u, unsigned tenant, unsigned family, unsigned slot) {
  Bench& b = u.b;
  SpareScene scene;
  const swl::TenantConfig& tc = b.config.tenant[tenant];
  const swl::FamilyConfig& fc = tc.bank[tc.active_bank & 1].family[family];
  const unsigned n = swl::entries_per_bucket(family);
  scene.bucket_a = (fc.table_base >> 6) + 3 + 8 * slot;
  scene.bucket_b = (fc.table_base >> 6) + 5 + 8 * slot;
  std::vector<Route> in_a = u.routes_for_bucket(tenant, family, scene.bucket_a, n + 2);
  std::vector<Route> in_b = u.routes_for_bucket(tenant, family, scene.bucket_b, n + 1);
  if (!b.checks.check(in_a.size() == n + 2 && in_b.size() == n + 1, "routes for buckets A and B of tenant %u", tenant)) {
    return scene;
  }
  for (unsigned i = 0; i < n; i++) {
    u.run(u.add(in_a[i]));
    u.run(u.add(in_b[i]));
  }
  scene.v = in_a[n];
  UpdateCommand first = u.add(scene.v);
  auto response = u.run(first);
  if (!response || !u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "V into spare X under A")) return scene;
  scene.spare = first.spare_bucket;
  scene.w = in_b[n];
  scene.z = in_a[n + 1];
  scene.ready = true;
  return scene;
}

// X must stay linked under A and nowhere else
void check_single_link(Updates& u, const SpareScene& scene, const char* what) {
  swl::BucketHeader header_a = swl::get_header(u.memory.read(scene.bucket_a << 6));
  swl::BucketHeader header_b = swl::get_header(u.memory.read(scene.bucket_b << 6));
  u.b.checks.check(header_a.overflow_valid && header_a.overflow_ptr == scene.spare, "%s: X still linked under A",
                   what);
  u.b.checks.check(!(header_b.overflow_valid && header_b.overflow_ptr == scene.spare),
                   "%s: X linked under B as well as under A", what);
}

UpdateCommand with_spare(UpdateCommand command, uint64_t spare) {
  command.spare_valid = true;
  command.spare_bucket = spare;
  return command;
}

}  // namespace

// Failed DELETEs of two tenants in flight together. Tenants 1 and 2 each hold
// the scene above, and DELETE V1 and DELETE V2 fail their header writes.
// Behind them ADD W3 of tenant 3 needs a fresh spare and must succeed, since
// only a failure of the ADD's own tenant counts. ADD W2 names X2 and ADD W1 a
// fresh spare, and both must be refused with UpdErrSpare at the spare write,
// because the engine cannot tell which bucket a failed DELETE left linked.
void test_update_spare_failed_tenants(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 100;
  u.writes.options.latency_max = 200;
  b.lookups.gap = 0.7;
  if (!b.checks.check(b.tenants() >= 4, "four tenants")) return;

  const unsigned family = 1;
  for (unsigned round = 0; round < 2; round++) {
    SpareScene scenes[4];
    for (unsigned t = 1; t < 4; t++) scenes[t] = spare_scene(u, t, family, round);
    if (!scenes[1].ready || !scenes[2].ready || !scenes[3].ready) break;

    std::set<uint64_t> to_fail{scenes[1].spare << 6, scenes[2].spare << 6};
    u.writes.fail = [&to_fail](const WriteRecord& record) { return to_fail.erase(record.address) > 0; };
    UpdateContext failing;
    failing.failing_write = 0;
    size_t before = u.received.size();
    u.send(u.remove(scenes[1].v), failing);
    u.send(u.remove(scenes[2].v), failing);
    u.send(u.add(scenes[3].w));
    u.send(with_spare(u.add(scenes[2].w), scenes[2].spare));
    u.send(u.add(scenes[1].w));
    for (unsigned i = 0; i < 40; i++) {
      const SpareScene& scene = scenes[1 + i % 3];
      const Route& route = i % 2 ? scene.w : scene.z;
      b.send(u.request(route.tenant, family, swl::random_key_under(route, u.rng)));
    }
    u.drain();
    u.writes.fail = nullptr;
    if (u.received.size() >= before + 5) {
      u.expect(u.received[before], UpdateStatus::WriteResp, UpdateStep::HeaderWrite, "DELETE V1");
      u.expect(u.received[before + 1], UpdateStatus::WriteResp, UpdateStep::HeaderWrite, "DELETE V2");
      u.expect(u.received[before + 2], UpdateStatus::Ok, UpdateStep::None, "ADD W3 of a third tenant");
      u.expect(u.received[before + 3], UpdateStatus::Spare, UpdateStep::SpareWrite, "ADD W2 naming X2");
      u.expect(u.received[before + 4], UpdateStatus::Spare, UpdateStep::SpareWrite, "ADD W1 with a fresh spare");
    }
    check_single_link(u, scenes[1], "tenant 1");
    check_single_link(u, scenes[2], "tenant 2");
    for (unsigned t = 1; t < 4; t++) {
      u.lookup(t, family, swl::random_key_under(scenes[t].w, u.rng), "W after the round");
      u.lookup(t, family, swl::random_key_under(scenes[t].v, u.rng), "V after the round");
    }
  }
  u.finish();
}

// A failed DELETE that has responded before the ADD is sent. DELETE V fails
// its header write (first run) or its length write (second run), and once its
// response is in, software sends ADD W on B with a fresh spare and ADD Z on A.
// The failure is no longer pending, so W takes its spare and succeeds, Z goes
// into X, and X stays linked under A only.
void test_update_spare_failure_responded(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 100;
  u.writes.options.latency_max = 200;
  b.lookups.gap = 0.7;

  const unsigned tenant = 2 % b.tenants();
  const unsigned family = 1;
  for (unsigned run = 0; run < 2; run++) {
    SpareScene scene = spare_scene(u, tenant, family, run);
    if (!scene.ready) break;
    uint64_t failing = u.writes.writes + run;
    u.writes.fail = [&failing](const WriteRecord& record) { return record.number == failing; };
    UpdateContext context;
    context.failing_write = static_cast<int>(run);
    auto response = u.run(u.remove(scene.v), context);
    u.writes.fail = nullptr;
    if (response) u.expect(*response, UpdateStatus::WriteResp, std::nullopt, "DELETE V with a failing write");

    UpdateCommand take = u.add(scene.w);
    b.checks.check(take.spare_valid && take.spare_bucket != scene.spare, "ADD W carries a fresh spare");
    size_t before = u.received.size();
    u.send(take);
    u.send(u.add(scene.z));
    for (unsigned i = 0; i < 40; i++) {
      const Route& route = i % 3 == 0 ? scene.v : (i % 3 == 1 ? scene.w : scene.z);
      b.send(u.request(tenant, family, swl::random_key_under(route, u.rng)));
    }
    u.drain();
    if (u.received.size() >= before + 2) {
      u.expect(u.received[before], UpdateStatus::Ok, UpdateStep::None, "ADD W after the failure responded");
      u.expect(u.received[before + 1], UpdateStatus::Ok, UpdateStep::None, "ADD Z on A");
    }
    check_single_link(u, scene, "after the failure responded");
    swl::BucketHeader header_b = swl::get_header(u.memory.read(scene.bucket_b << 6));
    b.checks.check(header_b.overflow_valid && header_b.overflow_ptr == take.spare_bucket,
                   "B links W's fresh spare");
  }
  u.finish();
}

// A DELETE that fails before its writes leaves X linked too. The read of X
// for DELETE V returns SLVERR, so V fails with UpdErrReadResp and writes
// nothing. ADD W on B names X as its spare, sent right behind. Written, X
// would lose V, whose DELETE failed, and sit under A and B. The test expects
// W to be refused with UpdErrSpare at the spare write, V to stay in the table
// and X to stay under A only.
void test_update_spare_after_failed_read(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 100;
  u.writes.options.latency_max = 200;

  const unsigned tenant = 2 % b.tenants();
  const unsigned family = 1;
  for (unsigned run = 0; run < 2; run++) {
    SpareScene scene = spare_scene(u, tenant, family, run);
    if (!scene.ready) break;
    const uint64_t x = scene.spare << 6;
    u.memory.mark_error(x);
    u.model->memory().mark_error(x);
    UpdateCommand remove = u.remove(scene.v);
    u.on_response = [&](const UpdateResponse&, const UpdateCommand& command) {
      if (command.tag != remove.tag) return;
      u.memory.clear_error(x);
      u.model->memory().clear_error(x);
    };
    UpdateContext refused;
    refused.spare_refused = 1;
    size_t before = u.received.size();
    u.send(remove);
    u.send(with_spare(u.add(scene.w), scene.spare), refused);
    u.wait_responses();
    u.on_response = nullptr;
    u.drain();
    if (u.received.size() >= before + 2) {
      u.expect(u.received[before], UpdateStatus::ReadResp, UpdateStep::OverflowRead, "DELETE V with a read error");
      u.expect(u.received[before + 1], UpdateStatus::Spare, UpdateStep::SpareWrite, "ADD W naming X");
    }
    check_single_link(u, scene, "after a failed read");
    u.lookup(tenant, family, swl::random_key_under(scene.v, u.rng), "V after its failed DELETE");
    auto response = u.run(u.add(scene.z));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD Z on A");
  }
  u.finish();
}

// A failed DELETE whose response leaves while the ADD behind it waits at the
// command port. Responses are held, so the engine fills up and drops command
// TREADY with ADD W (naming X) presented. DELETE V fails its length write,
// and when responses are released V responds first and W is taken after it.
// Software could not see the failure when it presented W and may not take a
// transfer back, so the test expects W to be refused with UpdErrSpare at the
// spare write and X to stay under A only. The fillers are bad opcodes, and a
// first pass counts how many commands the engine takes before it stops.
void test_update_spare_failed_before_accept(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 100;
  u.writes.options.latency_max = 200;
  b.env.watchdog = 40000;

  // Fillers rotate over the tenants other than the scene's, because more
  // commands of one tenant than the retirement queue holds trip the engine's
  // in-flight bound (see update_held_one_tenant)
  const unsigned scene_tenant = 2 % b.tenants();
  unsigned next_filler = 0;
  auto filler = [&] {
    unsigned tenant = next_filler++ % b.tenants();
    if (tenant == scene_tenant) tenant = next_filler++ % b.tenants();
    UpdateCommand bad = u.software->epoch_switch(tenant);
    bad.op = 7;
    return bad;
  };
  std::map<uint16_t, uint64_t> accepted_at;
  std::map<uint16_t, uint64_t> responded_at;
  auto saved_accept = u.driver.on_accept;
  u.driver.on_accept = [&](const UpdateCommand& command, uint64_t cycle) {
    saved_accept(command, cycle);
    accepted_at[command.tag] = cycle;
  };
  u.on_response = [&](const UpdateResponse& response, const UpdateCommand&) { responded_at[response.tag] = b.env.cycle(); };

  // Commands taken with responses held
  u.responses.hold_low = true;
  const uint64_t first = u.driver.accepted;
  for (unsigned i = 0; i < 8 * b.params.update_contexts; i++) u.send(filler());
  uint64_t last = first;
  for (unsigned quiet = 0; quiet < 600; quiet++) {
    b.env.run(1);
    if (u.driver.accepted != last) {
      last = u.driver.accepted;
      quiet = 0;
    }
  }
  const uint64_t capacity = u.driver.accepted - first;
  u.responses.hold_low = false;
  u.wait_responses();
  b.checks.note("the engine takes %llu commands with responses held", static_cast<unsigned long long>(capacity));
  if (!b.checks.check(capacity > 2 && capacity < 8 * b.params.update_contexts, "command TREADY dropped")) return;

  const unsigned family = 1;
  for (unsigned run = 0; run < 2; run++) {
    SpareScene scene = spare_scene(u, scene_tenant, family, run);
    if (!scene.ready) break;
    uint64_t failing = u.writes.writes + 1;
    u.writes.fail = [&failing](const WriteRecord& record) { return record.number == failing; };
    UpdateContext context;
    context.failing_write = 1;
    UpdateContext refused;
    refused.spare_refused = 1;

    size_t before = u.received.size();
    u.responses.hold_low = true;
    UpdateCommand remove = u.remove(scene.v);
    u.send(remove, context);
    for (uint64_t i = 0; i + 1 < capacity; i++) u.send(filler());
    UpdateCommand take = with_spare(u.add(scene.w), scene.spare);
    u.send(take, refused);
    b.env.run(1500);
    const bool waiting = u.driver.queued() == 1 && !accepted_at.count(take.tag);
    b.checks.check(waiting, "ADD W waits at the command port with responses held (run %u)", run);
    u.responses.hold_low = false;
    u.wait_responses();
    u.drain();
    u.writes.fail = nullptr;
    if (waiting && accepted_at.count(take.tag) && responded_at.count(remove.tag)) {
      b.checks.check(accepted_at[take.tag] > responded_at[remove.tag],
                     "ADD W taken at cycle %llu, after DELETE V's response at %llu",
                     static_cast<unsigned long long>(accepted_at[take.tag]),
                     static_cast<unsigned long long>(responded_at[remove.tag]));
    }
    if (u.received.size() > before + capacity) {
      u.expect(u.received[before], UpdateStatus::WriteResp, UpdateStep::LengthWrite, "DELETE V");
      u.expect(u.received[before + capacity], UpdateStatus::Spare, UpdateStep::SpareWrite,
               "ADD W presented before V's response");
    }
    check_single_link(u, scene, "ADD presented before the failure responded");
  }
  u.on_response = nullptr;
  u.driver.on_accept = saved_accept;
  u.finish();
}

namespace {

// Cycle of the first write to any of the buckets, or 0
struct FirstWrite {
  std::set<uint64_t> addresses;
  uint64_t cycle = 0;
};

// Primary and linked overflow bucket of a route in the model
std::set<uint64_t> buckets_of(Updates& u, const Route& route) {
  std::set<uint64_t> addresses{u.primary(route) << 6};
  swl::BucketHeader header = swl::get_header(u.model->memory().read(u.primary(route) << 6));
  if (header.overflow_valid) addresses.insert(header.overflow_ptr << 6);
  return addresses;
}

// A route of the tenant's IPv4 family nesting with none of the given routes
// and on a primary of its own
Route route_apart_from(Updates& u, unsigned tenant, const std::vector<Route>& others) {
  Route route;
  for (unsigned attempt = 0; attempt < 10000; attempt++) {
    route = swl::random_route(u.b.config, tenant, 0, u.rng);
    bool clear = !u.model->route(tenant, 0, route.length, route.prefix);
    for (const Route& other : others) clear &= !nested(route, other) && u.primary(route) != u.primary(other);
    if (clear) return route;
  }
  u.b.checks.fail("no route apart from the others");
  return route;
}

}  // namespace

// A route replaced by one that covers it: IPv4 lengths /24 and /16, X (/24 of
// K) in the table, then ADD Y (/16 of K) and DELETE X back to back with write
// responses held for 300 cycles, while lookups under X run every cycle. In
// odd rounds a slow ADD Q of a route that nests with neither goes first, with
// its bucket read taking 2,000 cycles, so Y's filter step waits for Q long
// after Y's context is freed. The DELETE must wait for that filter step, so
// every result is X or Y, never the default or a miss.
void test_update_replace_covering(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16}, {64, 48}, 2, 4);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;

  unsigned wrong = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant == 0 && result.family == 0 && result.status != swl::Status::Hit) wrong++;
  };
  for (unsigned round = 0; round < 6; round++) {
    const bool slow = round % 2 == 1;
    Key key = swl::random_key(0, u.rng);
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    if (u.model->route(0, 0, 16, y.prefix) || u.model->route(0, 0, 24, x.prefix)) continue;
    auto response = u.run(u.add(x));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD X");
    const Route q = route_apart_from(u, 0, {x, y});

    look_under(u, {x});
    b.env.run(300);
    u.writes.options.latency_min = 300;
    u.writes.options.latency_max = 300;
    size_t before = u.received.size();
    if (slow) {
      b.memory.latency_override[u.primary(q) << 6] = 2000;
      u.send(u.add(q));
    }
    u.send(u.add(y));
    u.send(u.remove(x));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    b.memory.latency_override.clear();
    u.writes.options.latency_min = 20;
    u.writes.options.latency_max = 120;
    u.drain();
    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "replacement by a covering route");
    }
    u.run(u.remove(y));
    if (slow) u.run(u.remove(q));
  }
  b.checks.check(wrong == 0, "%u lookups under X got no route while X or Y was present", wrong);
  u.finish();
}

// A DELETE behind ADDs of a covered and of a covering route: IPv4 lengths
// /24, /16 and /8, Y (/16 of K) in the table, then ADD X (/24 of K), ADD W
// (/8 of K) and DELETE Y with write responses held for 300 cycles, while
// lookups under X and under Y run every cycle. In odd rounds a slow ADD Q of
// a route that nests with none of them goes first. Y's DELETE must wait for
// the filter steps of both ADDs, so no lookup gets the default or a miss.
// The scoreboard also fails a result of W under X or of the default under Y,
// since a set that holds the DELETE holds both ADDs.
void test_update_delete_behind_adds(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16, 8}, {64, 48, 32}, 3, 4);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;

  unsigned wrong = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant == 0 && result.family == 0 && result.status != swl::Status::Hit) wrong++;
  };
  for (unsigned round = 0; round < 6; round++) {
    const bool slow = round % 2 == 1;
    Key key = swl::random_key(0, u.rng);
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    Route w{0, 0, key.masked(8), 8, static_cast<uint32_t>(0x300000 + round)};
    if (u.model->route(0, 0, 8, w.prefix) || u.model->route(0, 0, 16, y.prefix) ||
        u.model->route(0, 0, 24, x.prefix)) {
      continue;
    }
    auto response = u.run(u.add(y));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD Y");
    const Route q = route_apart_from(u, 0, {x, y, w});

    look_under(u, {x, y});
    b.env.run(300);
    u.writes.options.latency_min = 300;
    u.writes.options.latency_max = 300;
    size_t before = u.received.size();
    if (slow) {
      b.memory.latency_override[u.primary(q) << 6] = 2000;
      u.send(u.add(q));
    }
    u.send(u.add(x));
    u.send(u.add(w));
    u.send(u.remove(y));
    u.wait_responses();
    b.env.run(600);
    u.on_tick = nullptr;
    b.memory.latency_override.clear();
    u.writes.options.latency_min = 20;
    u.writes.options.latency_max = 120;
    u.drain();
    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "ADD X, ADD W and DELETE Y");
    }
    u.run(u.remove(x));
    u.run(u.remove(w));
    if (slow) u.run(u.remove(q));
  }
  b.checks.check(wrong == 0, "%u lookups under Y got no route while X, Y or W was present", wrong);
  u.finish();
}

// A DELETE behind an ADD of its own tenant whose route does not nest with
// its own: ADD Q with its bucket read taking 2,000 cycles, then DELETE P.
// The DELETE waits only for commands of nesting routes, so it must make its
// first write before Q's read returns. Lookups under P run throughout.
void test_update_delete_past_add(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 6)));
  add_initial_routes(b, 4, u.rng);
  std::vector<Route> victims = routes_apart(u, 0, 4);
  u.take_tables();
  b.memory.options.latency_min = 20;
  b.memory.options.latency_max = 60;
  u.writes.options.latency_min = 20;
  u.writes.options.latency_max = 60;
  b.env.watchdog = 40000;
  if (victims.size() < 4) return;

  for (unsigned round = 0; round < 4; round++) {
    const Route p = victims[round];
    const Route q = route_apart_from(u, 0, victims);
    const uint64_t slow_address = u.primary(q) << 6;
    FirstWrite first;
    first.addresses = buckets_of(u, p);
    uint64_t slow_return = 0;
    b.memory.latency_override[slow_address] = 2000;
    b.memory.on_beat = [&](unsigned, uint64_t address, bool last, uint64_t cycle) {
      if (address == slow_address && last && !slow_return) slow_return = cycle;
    };
    u.writes.on_write = [&, window_check = u.writes.on_write](const WriteRecord& record) {
      window_check(record);
      if (first.addresses.count(record.address) && !first.cycle) first.cycle = record.cycle;
    };
    // Lookups under Q would be slow too, and the DELETE's drain waits for them
    look_under(u, {p});
    size_t before = u.received.size();
    u.send(u.add(q));
    u.send(u.remove(p));
    u.wait_responses(100000);
    u.on_tick = nullptr;
    b.memory.latency_override.clear();
    u.drain();
    b.checks.check(first.cycle && slow_return && first.cycle < slow_return,
                   "DELETE P wrote at cycle %llu, after the read of the earlier ADD Q returned at %llu",
                   static_cast<unsigned long long>(first.cycle), static_cast<unsigned long long>(slow_return));
    if (u.received.size() >= before + 2) {
      u.expect(u.received[before], UpdateStatus::Ok, UpdateStep::None, "slow ADD Q");
      u.expect(u.received[before + 1], UpdateStatus::Ok, UpdateStep::None, "DELETE P");
    }
    u.lookup(0, p.family, swl::random_key_under(p, u.rng), "deleted route");
    u.run(u.add(p));
    u.run(u.remove(q));
  }
  b.memory.on_beat = nullptr;
  u.finish();
}

// A DELETE group with an ADD between two of its members. First form: DELETE
// P, ADD Q and DELETE R, where Q nests with neither and its read takes 2,000
// cycles while the other reads take 300. Neither DELETE waits for Q, so both
// must make their first writes before Q's read returns. R has its turn a
// cycle or two after P and may miss P's flip, which costs it one drain. Second form: W (/8)
// and R (/16 of K) in the table, DELETE P with its read taking 2,000 cycles,
// ADD X (/24 of K) and DELETE R. R covers X, so it must make its first write
// after X's last write response, and no lookup under X may get W, the
// default or a miss.
void test_update_delete_group_split(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16, 8}, {64, 48, 32}, 3, 6);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  std::vector<Route> apart = routes_apart(u, 0, 2);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;
  if (apart.size() < 2) return;

  uint32_t w_nexthop = 0;
  unsigned wrong = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (!w_nexthop || result.tenant != 0 || result.family != 0) return;
    if (result.status != swl::Status::Hit || result.nexthop == w_nexthop) wrong++;
  };
  const auto window_check = u.writes.on_write;
  for (unsigned round = 0; round < 4; round++) {
    // DELETE P, ADD Q, DELETE R on routes that do not nest
    {
      const Route p = apart[0];
      const Route r = apart[1];
      const Route q = route_apart_from(u, 0, apart);
      const uint64_t slow_address = u.primary(q) << 6;
      FirstWrite first_p;
      FirstWrite first_r;
      first_p.addresses = buckets_of(u, p);
      first_r.addresses = buckets_of(u, r);
      uint64_t slow_return = 0;
      // Reads of one length, so that P and R have their turns together
      b.memory.options.latency_min = 300;
      b.memory.options.latency_max = 300;
      b.memory.latency_override[slow_address] = 2000;
      b.memory.on_beat = [&](unsigned, uint64_t address, bool last, uint64_t cycle) {
        if (address == slow_address && last && !slow_return) slow_return = cycle;
      };
      u.writes.on_write = [&](const WriteRecord& record) {
        window_check(record);
        if (first_p.addresses.count(record.address) && !first_p.cycle) first_p.cycle = record.cycle;
        if (first_r.addresses.count(record.address) && !first_r.cycle) first_r.cycle = record.cycle;
      };
      look_under(u, {p, r});
      size_t before = u.received.size();
      u.send(u.remove(p));
      u.send(u.add(q));
      u.send(u.remove(r));
      u.wait_responses(100000);
      u.on_tick = nullptr;
      b.memory.latency_override.clear();
      b.memory.on_beat = nullptr;
      u.writes.on_write = window_check;
      measure_memory(b);
      u.drain();
      b.checks.check(first_p.cycle && first_r.cycle && slow_return && first_p.cycle < slow_return &&
                         first_r.cycle < slow_return,
                     "round %u: first writes of P at %llu and R at %llu, Q's read returned at %llu; expected both "
                     "before it", round, static_cast<unsigned long long>(first_p.cycle),
                     static_cast<unsigned long long>(first_r.cycle), static_cast<unsigned long long>(slow_return));
      for (size_t i = before; i < u.received.size(); i++) {
        u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "DELETE P, ADD Q, DELETE R");
      }
      u.run(u.add(p));
      u.run(u.add(r));
      u.run(u.remove(q));
    }

    // DELETE P, ADD X, DELETE R with R covering X
    {
      Key key = swl::random_key(0, u.rng);
      Route w{0, 0, key.masked(8), 8, static_cast<uint32_t>(0x300000 + round)};
      Route r{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
      Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
      // R's writes must not be taken for X's
      if (u.model->route(0, 0, 8, w.prefix) || u.model->route(0, 0, 16, r.prefix) ||
          u.model->route(0, 0, 24, x.prefix) || u.primary(r) == u.primary(x)) {
        continue;
      }
      const Route p = route_apart_from(u, 0, {w, r, x});
      for (const Route& route : {w, r, p}) u.run(u.add(route));
      const uint64_t slow_address = u.primary(p) << 6;
      FirstWrite first_r;
      first_r.addresses = buckets_of(u, r);
      const std::set<uint64_t> x_buckets = buckets_of(u, x);
      uint64_t x_last_response = 0;
      u.writes.on_write = [&](const WriteRecord& record) {
        window_check(record);
        if (first_r.addresses.count(record.address) && !first_r.cycle) first_r.cycle = record.cycle;
      };
      u.writes.on_response = [&](const WriteRecord& record) {
        if (x_buckets.count(record.address)) x_last_response = b.env.cycle();
      };
      b.memory.latency_override[slow_address] = 2000;
      w_nexthop = w.nexthop;
      look_under(u, {x});
      b.env.run(300);
      size_t before = u.received.size();
      u.send(u.remove(p));
      u.send(u.add(x));
      u.send(u.remove(r));
      u.wait_responses(100000);
      b.env.run(600);
      u.on_tick = nullptr;
      b.memory.latency_override.clear();
      u.writes.on_write = window_check;
      u.writes.on_response = nullptr;
      u.drain();
      w_nexthop = 0;
      b.checks.check(first_r.cycle && x_last_response && first_r.cycle > x_last_response,
                     "round %u: DELETE R wrote at %llu, before ADD X's last write response at %llu", round,
                     static_cast<unsigned long long>(first_r.cycle), static_cast<unsigned long long>(x_last_response));
      for (size_t i = before; i < u.received.size(); i++) {
        u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "DELETE P, ADD X, DELETE R");
      }
      u.run(u.remove(x));
      u.run(u.remove(w));
    }
  }
  b.checks.check(wrong == 0, "%u lookups under X got W, the default or no route", wrong);
  u.finish();
}

// An EPOCH_SWITCH in the middle of a DELETE group: DELETE P, ADD Q with its
// bucket read taking 2,000 cycles, EPOCH_SWITCH and DELETE R, none of the
// routes nesting. The switch waits for Q to retire and R for the switch's
// answer, so R's first write must follow Q's response, although R nests
// with nothing. Lookups under P and R run throughout, and the switch goes
// both ways over the rounds.
void test_update_epoch_mid_group(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16, 8}, {64, 48, 32}, 3, 6);
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  std::vector<Route> routes = routes_apart(u, 0, 2);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;
  if (routes.size() < 2) return;

  const auto window_check = u.writes.on_write;
  for (unsigned round = 0; round < 4; round++) {
    const Route p = routes[0];
    const Route r = routes[1];
    const Route q = route_apart_from(u, 0, routes);
    FirstWrite first_r;
    first_r.addresses = buckets_of(u, r);
    u.writes.on_write = [&](const WriteRecord& record) {
      window_check(record);
      if (first_r.addresses.count(record.address) && !first_r.cycle) first_r.cycle = record.cycle;
    };
    UpdateCommand add_q = u.add(q);
    uint64_t q_response = 0;
    u.on_response = [&](const UpdateResponse& response, const UpdateCommand&) {
      if (response.tag == add_q.tag) q_response = b.env.cycle();
    };
    b.memory.latency_override[u.primary(q) << 6] = 2000;
    look_under(u, routes);
    b.env.run(400);
    size_t before = u.received.size();
    u.send(u.remove(p));
    u.send(add_q);
    u.send(u.software->epoch_switch(0));
    u.send(u.remove(r));
    u.wait_responses(100000);
    b.env.run(600);
    u.on_tick = nullptr;
    u.on_response = nullptr;
    u.writes.on_write = window_check;
    b.memory.latency_override.clear();
    u.drain();
    b.checks.check(first_r.cycle && q_response && first_r.cycle > q_response,
                   "round %u: DELETE R wrote at %llu, before the ADD ahead of the switch responded at %llu", round,
                   static_cast<unsigned long long>(first_r.cycle), static_cast<unsigned long long>(q_response));
    const char* names[] = {"DELETE P", "ADD Q", "EPOCH_SWITCH", "DELETE R"};
    for (size_t i = 0; i < 4 && before + i < u.received.size(); i++) {
      u.expect(u.received[before + i], UpdateStatus::Ok, std::nullopt, names[i]);
    }
    u.run(u.remove(q));
    for (const Route& route : routes) u.run(u.add(route));
  }
  u.finish();
}

// Route replacements at twice the target's rate, measured without a target
// of their own
void test_perf_update_replace_one_tenant_double(Bench& b) { run_perf_update(b, 32, UpdateMix::ReplaceOne, false); }
void test_perf_update_replace_spread_double(Bench& b) { run_perf_update(b, 32, UpdateMix::ReplaceSpread, false); }

// Update responses held while every command is of one tenant: more commands
// of tenant 0 are taken than the retirement queue holds, counting the
// response queue and the stages ahead of the queue. Bad opcodes first, then
// FILTER_WRITEs that rewrite the tenant's words with their values. Once
// responses are released every command must answer with the model's status,
// and the design's assertions must hold throughout.
void test_update_held_one_tenant(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 4, u.rng, 1);
  u.take_tables();
  std::vector<Route> live = b.tables->routes();
  b.env.watchdog = 40000;

  for (unsigned round = 0; round < 2; round++) {
    u.responses.hold_low = true;
    const uint64_t first = u.driver.accepted;
    for (unsigned i = 0; i < 6 * b.params.update_contexts; i++) {
      if (round == 0) {
        UpdateCommand bad = u.software->epoch_switch(0);
        bad.op = 7;
        u.send(bad);
        continue;
      }
      const Route& route = live[u.rng() % live.size()];
      unsigned slot = 0;
      unsigned word = 0;
      uint64_t mask = 0;
      if (route.tenant == 0 && u.software->filter_position(route, 0, slot, word, mask)) {
        u.send(u.software->filter_write(0, route.family, slot, word, u.model->filters().word(slot, word)));
      }
    }
    b.env.run(2000);
    b.checks.note("round %u: %llu commands of tenant 0 taken with responses held", round,
                  static_cast<unsigned long long>(u.driver.accepted - first));
    u.responses.hold_low = false;
    u.wait_responses();
  }
  u.finish();
}

// A DELETE behind a FILTER_WRITE that sets the bit of a route under its own:
// IPv4 lengths /24 and /16, Y (/16 of K) in the table. A slow ADD P of tenant
// 1 holds every response back, and then tenant 0 sends ADD X (/24 of K)
// without its filter word, a slow ADD Q of a route that nests with neither,
// the FILTER_WRITE that sets X's bit, and DELETE Y, back to back while
// lookups under X run every cycle. The reads of P and Q take 3,000 and 2,000
// cycles. X passes its filter step at once, so only the FILTER_WRITE, whose
// step follows Q's, holds Y's turn. Y must make its first write after Q's
// read has returned, and no lookup may get the default or a miss. P keeps
// X's response back so that every lookup of the window overlaps X, because
// the scoreboard takes a route in the table to be found.
void test_update_delete_behind_filter_write(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16}, {64, 48}, 2, 4);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;

  unsigned wrong = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant == 0 && result.family == 0 && result.status != swl::Status::Hit) wrong++;
  };
  const auto window_check = u.writes.on_write;
  unsigned rounds_run = 0;
  for (unsigned round = 0; round < 6; round++) {
    Key key = swl::random_key(0, u.rng);
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    if (u.model->route(0, 0, 16, y.prefix) || u.model->route(0, 0, 24, x.prefix) || u.primary(x) == u.primary(y)) {
      continue;
    }

    // X's bit must still be clear, so that only the FILTER_WRITE sets it
    unsigned slot = 0;
    unsigned word = 0;
    uint64_t mask = 0;
    if (!u.software->filter_position(x, 0, slot, word, mask)) continue;
    if ((u.model->filters().word(slot, word) & mask) == mask) continue;
    rounds_run++;
    auto response = u.run(u.add(y));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD Y");

    const Route p = swl::random_route(b.config, 1, 0, u.rng);
    const Route q = route_apart_from(u, 0, {x, y});
    const uint64_t held_address = u.primary(p) << 6;
    const uint64_t slow_address = u.primary(q) << 6;
    FirstWrite first_y;
    first_y.addresses = buckets_of(u, y);
    uint64_t slow_return = 0;
    b.memory.latency_override[held_address] = 3000;
    b.memory.latency_override[slow_address] = 2000;
    b.memory.on_beat = [&](unsigned, uint64_t address, bool last, uint64_t cycle) {
      if (address == slow_address && last && !slow_return) slow_return = cycle;
    };
    u.writes.on_write = [&](const WriteRecord& record) {
      window_check(record);
      if (first_y.addresses.count(record.address) && !first_y.cycle) first_y.cycle = record.cycle;
    };

    look_under(u, {x});
    b.env.run(300);
    size_t before = u.received.size();
    UpdateCommand add_x = u.add(x);
    add_x.filter_valid = false;
    u.send(u.add(p));
    u.send(add_x);
    u.send(u.add(q));
    u.send(u.software->filter_write(0, 0, slot, word, u.software->word(slot, word)));
    u.send(u.remove(y));
    u.wait_responses(100000);
    b.env.run(600);
    u.on_tick = nullptr;
    b.memory.latency_override.clear();
    b.memory.on_beat = nullptr;
    u.writes.on_write = window_check;
    u.drain();

    b.checks.check(first_y.cycle && slow_return && first_y.cycle > slow_return,
                   "round %u: DELETE Y wrote at %llu, before the FILTER_WRITE ahead of it could pass the slow ADD "
                   "(read returned at %llu)", round, static_cast<unsigned long long>(first_y.cycle),
                   static_cast<unsigned long long>(slow_return));
    b.checks.note("round %u: DELETE Y wrote %lld cycles after the slow ADD's read returned", round,
                  static_cast<long long>(first_y.cycle) - static_cast<long long>(slow_return));
    const char* names[] = {"held ADD P of tenant 1", "ADD X without its filter word", "slow ADD Q",
                           "FILTER_WRITE of X's word", "DELETE Y"};
    for (size_t i = 0; i < 5 && before + i < u.received.size(); i++) {
      u.expect(u.received[before + i], UpdateStatus::Ok, UpdateStep::None, names[i]);
    }
    u.lookup(0, 0, swl::random_key_under(x, u.rng), "X once its bit is set");
    u.run(u.remove(x));
    u.run(u.remove(q));
    u.run(u.remove(p));
  }
  b.checks.check(rounds_run >= 3, "only %u rounds found X's filter bit clear", rounds_run);
  b.checks.check(wrong == 0, "%u lookups under X got no route while X or Y was present", wrong);
  u.finish();
}

// A DELETE that starts after the nesting ADD ahead of it has freed its
// context, while that ADD's filter word still waits behind a slow command:
// IPv4 lengths /24 and /16, Y (/16 of K) in the table. ADD Q of a route that
// nests with neither, whose bucket read takes 3,000 cycles, ADD X (/24 of K),
// U - 1 next-hop changes of tenant 1 whose reads take 1,000 cycles, and
// DELETE Y, back to back while lookups under X run every cycle. Q, X and the
// changes ask for one context more than there are, so the last change reads
// only after X has freed its context, and Y starts after it. X's filter step
// follows Q's, so Y must make its first write after Q's read has returned and
// no lookup may get the default or a miss.
void test_update_delete_freed_add(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16}, {64, 48}, 2, 6);
  config.tenant[0].bank[0].family[0].default_valid = true;
  config.tenant[0].bank[0].family[0].default_nexthop = 0xDEF;
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  const unsigned count = b.params.update_contexts - 1;
  std::vector<Route> changes = routes_apart(u, 1, count);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;
  if (changes.size() < count) return;

  unsigned wrong = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant == 0 && result.family == 0 && result.status != swl::Status::Hit) wrong++;
  };

  // First read of the last change, and the last write response on X's buckets
  uint64_t last_change_address = 0;
  uint64_t last_change_read = 0;
  std::set<uint64_t> x_buckets;
  uint64_t x_last_response = 0;
  b.memory.on_ar = [&, saved = b.memory.on_ar](const ArRecord& record) {
    saved(record);
    if (record.address == last_change_address && !last_change_read) last_change_read = record.cycle;
  };
  u.writes.on_response = [&](const WriteRecord& record) {
    if (x_buckets.count(record.address)) x_last_response = b.env.cycle();
  };
  const auto window_check = u.writes.on_write;

  unsigned rounds_run = 0;
  for (unsigned round = 0; round < 4; round++) {
    Key key = swl::random_key(0, u.rng);
    Route x{0, 0, key.masked(24), 24, static_cast<uint32_t>(0x200000 + round)};
    Route y{0, 0, key.masked(16), 16, static_cast<uint32_t>(0x100000 + round)};
    if (u.model->route(0, 0, 16, y.prefix) || u.model->route(0, 0, 24, x.prefix) || u.primary(x) == u.primary(y)) {
      continue;
    }
    rounds_run++;
    auto response = u.run(u.add(y));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD Y");
    const Route q = route_apart_from(u, 0, {x, y});

    const uint64_t slow_address = u.primary(q) << 6;
    uint64_t slow_return = 0;
    FirstWrite first_y;
    first_y.addresses = buckets_of(u, y);
    x_buckets = buckets_of(u, x);
    x_last_response = 0;
    last_change_address = u.primary(changes.back()) << 6;
    last_change_read = 0;
    b.memory.latency_override[slow_address] = 3000;
    for (const Route& change : changes) b.memory.latency_override[u.primary(change) << 6] = 1000;
    b.memory.on_beat = [&](unsigned, uint64_t address, bool last, uint64_t cycle) {
      if (address == slow_address && last && !slow_return) slow_return = cycle;
    };
    u.writes.on_write = [&](const WriteRecord& record) {
      window_check(record);
      if (first_y.addresses.count(record.address) && !first_y.cycle) first_y.cycle = record.cycle;
    };

    look_under(u, {x});
    b.env.run(300);
    size_t before = u.received.size();
    u.send(u.add(q));
    u.send(u.add(x));
    for (Route& change : changes) {
      change.nexthop = (change.nexthop + 1) & 0xFFFFFF;
      u.send(u.add(change));
    }
    u.send(u.remove(y));
    u.wait_responses(100000);
    b.env.run(600);
    u.on_tick = nullptr;
    b.memory.latency_override.clear();
    b.memory.on_beat = nullptr;
    u.writes.on_write = window_check;
    last_change_address = 0;
    u.drain();

    b.checks.check(last_change_read && x_last_response && last_change_read > x_last_response,
                   "round %u: the last next-hop change read at %llu, X's last write response came at %llu; the "
                   "DELETE did not start after X had freed its context", round,
                   static_cast<unsigned long long>(last_change_read),
                   static_cast<unsigned long long>(x_last_response));
    b.checks.check(first_y.cycle && slow_return && first_y.cycle > slow_return,
                   "round %u: DELETE Y wrote at %llu, before X's filter step could pass the slow ADD (read "
                   "returned at %llu)", round, static_cast<unsigned long long>(first_y.cycle),
                   static_cast<unsigned long long>(slow_return));
    b.checks.note("round %u: the last change read %lld cycles after X's last write response, and DELETE Y wrote "
                  "%lld cycles after the slow ADD's read returned", round,
                  static_cast<long long>(last_change_read) - static_cast<long long>(x_last_response),
                  static_cast<long long>(first_y.cycle) - static_cast<long long>(slow_return));
    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "slow ADD, ADD X, next-hop changes and DELETE Y");
    }
    u.lookup(0, 0, swl::random_key_under(x, u.rng), "X after DELETE Y");
    u.run(u.remove(x));
    u.run(u.remove(q));
  }
  u.writes.on_response = nullptr;
  b.checks.check(rounds_run >= 2, "only %u rounds found K free", rounds_run);
  b.checks.check(wrong == 0, "%u lookups under X got no route while X or Y was present", wrong);
  u.finish();
}

// The nested pair taken in consecutive cycles: Y (/16 or /48 of K) and X
// (/24 or /64 of K) on different primaries, DELETE Y and then DELETE X with
// every read of Y's primary taking 2,000 cycles. X's covering compare is made
// in the cycle in which Y starts, so it must see Y through the bypass, and X
// may read its bucket only after Y's last write response. Rounds go through
// both families, with no lookups, where every read of X's primary is the
// engine's and is timed, and with lookups under X every cycle, none of which
// may return Y.
void test_update_delete_nested_consecutive(Bench& b) {
  Updates u(b);
  swl::Config config = lengths_config(b, u.rng, {24, 16}, {64, 48}, 2, 4);
  for (unsigned f = 0; f < 2; f++) {
    config.tenant[0].bank[0].family[f].default_valid = true;
    config.tenant[0].bank[0].family[f].default_nexthop = 0xDE0 + f;
  }
  config.tenant[0].bank[1] = config.tenant[0].bank[0];
  u.start(config);
  add_initial_routes(b, 4, u.rng, 1);
  u.take_tables();
  measure_memory(b);
  b.env.watchdog = 40000;

  unsigned y_results = 0;
  uint32_t y_nexthop = 0;
  u.on_result = [&](uint64_t word, uint64_t) {
    swl::Result result = swl::Result::unpack(word);
    if (result.tenant != 0 || result.status != swl::Status::Hit) return;
    if (y_nexthop && result.nexthop == y_nexthop) y_results++;
  };

  // Handshake cycles by tag, reads of X's primary and write responses on Y's
  // buckets
  std::map<uint16_t, uint64_t> taken;
  u.driver.on_accept = [&, saved = u.driver.on_accept](const UpdateCommand& command, uint64_t cycle) {
    saved(command, cycle);
    taken[command.tag] = cycle;
  };
  uint64_t x_address = 0;
  uint64_t x_read = 0;
  b.memory.on_ar = [&, saved = b.memory.on_ar](const ArRecord& record) {
    saved(record);
    if (record.address == x_address && !x_read) x_read = record.cycle;
  };
  std::set<uint64_t> y_buckets;
  uint64_t y_last_response = 0;
  u.writes.on_response = [&](const WriteRecord& record) {
    if (y_buckets.count(record.address)) y_last_response = std::max(y_last_response, b.env.cycle());
  };

  unsigned timed = 0;
  unsigned watched = 0;
  for (unsigned round = 0; round < 8; round++) {
    const unsigned family = round % 2;
    const bool lookups = (round / 2) % 2 == 1;
    const unsigned longer = family == swl::kFamilyV4 ? 24 : 64;
    const unsigned shorter = family == swl::kFamilyV4 ? 16 : 48;
    Key key = swl::random_key(family, u.rng);
    Route y{0, family, key.masked(shorter), shorter, static_cast<uint32_t>(0x100000 + round)};
    Route x{0, family, key.masked(longer), longer, static_cast<uint32_t>(0x200000 + round)};
    if (u.model->route(0, family, shorter, y.prefix) || u.model->route(0, family, longer, x.prefix) ||
        u.primary(x) == u.primary(y)) {
      continue;
    }
    for (const Route& route : {y, x}) {
      auto response = u.run(u.add(route));
      if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "initial route");
    }

    b.memory.latency_override[u.primary(y) << 6] = 2000;
    y_buckets = buckets_of(u, y);
    y_last_response = 0;
    x_read = 0;
    if (lookups) {
      y_nexthop = y.nexthop;
      look_under(u, {x});
      b.env.run(300);
    } else {
      x_address = u.primary(x) << 6;
    }
    size_t before = u.received.size();
    const UpdateCommand delete_y = u.remove(y);
    const UpdateCommand delete_x = u.remove(x);
    u.send(delete_y);
    u.send(delete_x);
    u.wait_responses(100000);
    b.env.run(600);
    u.on_tick = nullptr;
    u.drain();
    b.memory.latency_override.clear();
    y_nexthop = 0;
    x_address = 0;

    const bool consecutive = taken.count(delete_y.tag) && taken.count(delete_x.tag) &&
                             taken[delete_x.tag] == taken[delete_y.tag] + 1;
    b.checks.check(consecutive, "round %u: DELETE Y taken at %llu and DELETE X at %llu, not in consecutive cycles",
                   round, static_cast<unsigned long long>(taken[delete_y.tag]),
                   static_cast<unsigned long long>(taken[delete_x.tag]));
    if (lookups) {
      watched++;
    } else {
      timed++;
      b.checks.check(x_read && y_last_response && x_read > y_last_response,
                     "round %u: DELETE X read its bucket at %llu, DELETE Y's last write response came at %llu", round,
                     static_cast<unsigned long long>(x_read), static_cast<unsigned long long>(y_last_response));
      b.checks.note("round %u: DELETE X read its bucket %lld cycles after DELETE Y's last write response", round,
                    static_cast<long long>(x_read) - static_cast<long long>(y_last_response));
    }
    for (size_t i = before; i < u.received.size(); i++) {
      u.expect(u.received[i], UpdateStatus::Ok, UpdateStep::None, "DELETE of the nested pair");
    }
  }
  u.writes.on_response = nullptr;
  b.checks.check(timed >= 2 && watched >= 2, "%u timed rounds and %u rounds with lookups", timed, watched);
  b.checks.check(y_results == 0, "%u lookups under X returned Y after DELETE Y and DELETE X", y_results);
  u.finish();
}

// Spare ADDs behind failures that write nothing. In the first run DELETE V
// of the scene above carries a filter word outside the tenant's regions, so
// it is refused at its check and leaves X linked under A, and ADD W on B
// naming X follows right behind. In the second run a DELETE of an absent
// route of the tenant fails with UpdErrNotFound, and ADD W on B with a fresh
// spare follows right behind. Any failure of the tenant that had not
// responded when the ADD was first presented refuses its spare, so both ADDs
// must be refused with UpdErrSpare at the spare write, and X must stay
// linked under A only.
void test_update_spare_after_failed_check(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 2, u.rng, 1);
  u.take_tables();
  u.writes.options.latency_min = 100;
  u.writes.options.latency_max = 200;

  const unsigned tenant = 2 % b.tenants();
  const unsigned family = 1;
  const swl::TenantConfig& tc = b.config.tenant[tenant];
  const swl::FamilyConfig& fc = tc.bank[tc.active_bank & 1].family[family];
  UpdateContext refused;
  refused.spare_refused = 1;
  for (unsigned run = 0; run < 2; run++) {
    SpareScene scene = spare_scene(u, tenant, family, run);
    if (!scene.ready) break;
    size_t before = u.received.size();
    if (run == 0) {
      UpdateCommand remove = u.remove(scene.v);
      remove.filter_word = (fc.region_base + (1u << fc.region_log2)) % b.params.bank_words;
      u.send(remove);
      u.send(with_spare(u.add(scene.w), scene.spare), refused);
    } else {
      std::vector<Route> absent = u.routes_for_bucket(tenant, family, scene.bucket_b, 1);
      if (absent.empty()) break;
      UpdateCommand remove = u.remove(absent[0]);
      UpdateCommand take = u.add(scene.w);
      b.checks.check(take.spare_valid && take.spare_bucket != scene.spare, "ADD W carries a fresh spare");
      u.send(remove);
      u.send(take, refused);
    }
    u.wait_responses();
    u.drain();
    if (u.received.size() >= before + 2) {
      if (run == 0) {
        u.expect(u.received[before], UpdateStatus::FilterRegion, UpdateStep::Check, "DELETE V refused at its check");
      } else {
        u.expect(u.received[before], UpdateStatus::NotFound, std::nullopt, "DELETE of an absent route");
      }
      u.expect(u.received[before + 1], UpdateStatus::Spare, UpdateStep::SpareWrite, "ADD W behind the failure");
    }
    check_single_link(u, scene, run == 0 ? "after a DELETE refused at its check" : "after a DELETE that found nothing");
    u.lookup(tenant, family, swl::random_key_under(scene.v, u.rng), "V after the round");
    auto response = u.run(u.add(scene.z));
    if (response) u.expect(*response, UpdateStatus::Ok, UpdateStep::None, "ADD Z on A");
  }
  u.finish();
}

namespace {

constexpr uint32_t kEveryCause = 0x3F;

std::string cause_name(uint32_t cause) {
  static const char* const kNames[] = {"CREDIT_OVERFLOW", "READ_RESP", "OVERFLOW_WINDOW", "DRAIN_DONE", "UPDATE",
                                       "BAD_TENANT"};
  for (unsigned bit = 0; bit < 6; bit++) {
    if (cause == 1u << bit) return kNames[bit];
  }
  return "causes 0x" + std::to_string(cause);
}

void expect_irq(Bench& b, bool high, const std::string& what) {
  b.env.run(4);
  b.checks.check(b.env.pins().irq == high, "irq_o %d %s, expected %d", b.env.pins().irq, what.c_str(), high);
}

// A key that is a candidate at every length of the tenant's family without
// a route, and the primary bucket of its longest candidate
struct FalseKey {
  Key key;
  uint64_t bucket = 0;
  bool ready = false;
};

FalseKey false_key(Bench& b, unsigned tenant, unsigned family, std::mt19937_64& rng) {
  FalseKey found;
  for (unsigned attempt = 0; attempt < 100 && !found.ready; attempt++) {
    found.key = swl::random_key(family, rng);
    LookupRequest request;
    request.key = found.key;
    request.tenant = tenant;
    request.family = family;
    if (swl::predict(b.config, b.tables->filters(), b.tables->memory(), request).result.status == swl::Status::Hit) {
      continue;
    }
    b.tables->inject_all_false_positives(tenant, family, found.key);
    swl::Prediction prediction = swl::predict(b.config, b.tables->filters(), b.tables->memory(), request);
    if (prediction.reads.empty()) continue;
    found.bucket = prediction.reads.front().address;
    found.ready = true;
  }
  b.checks.check(found.ready, "no false-positive key for tenant %u", tenant);
  return found;
}

}  // namespace

// ERR_STATUS cause by cause: each one alone with its tenant in ERR_TENANT and
// irq_o under IRQ_MASK, reads that leave it, clears of other bits, of
// reserved bits and of nothing that leave it, and its own clear. Then every
// cause at once cleared one bit at a time, and a clear of one cause at every
// offset around the arrival of another, which must survive.
void test_error_status(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 4, u.rng);
  const unsigned tenants = b.tenants();
  const unsigned credit_tenant = 1 % tenants;
  const unsigned read_tenant = 2 % tenants;
  const unsigned window_tenant = 3 % tenants;
  const unsigned update_tenant = tenants - 1;
  const unsigned drain_tenant = 0;
  const unsigned absent_tenant = tenants + 5;

  // A read error on the longest candidate of one key, an overflow pointer
  // past the window on that of another
  FalseKey read_key = false_key(b, read_tenant, 0, u.rng);
  FalseKey window_key = false_key(b, window_tenant, 1, u.rng);
  if (!read_key.ready || !window_key.ready) return;
  const swl::TenantConfig& wc = b.config.tenant[window_tenant];
  b.tables->mark_error(read_key.bucket);
  b.tables->link(window_key.bucket, wc.window_base + (uint64_t{1} << wc.window_log2));
  u.starved[credit_tenant] = true;
  u.take_tables();
  measure_memory(b);
  for (const auto& [key, tenant, family, cause] :
       {std::make_tuple(read_key.key, read_tenant, 0u, swl::kErrReadResp),
        std::make_tuple(window_key.key, window_tenant, 1u, swl::kErrOverflowWindow)}) {
    LookupRequest request;
    request.key = key;
    request.tenant = tenant;
    request.family = family;
    swl::Prediction prediction = swl::predict(b.config, u.model->filters(), u.model->memory(), request);
    b.checks.check(prediction.err_causes == cause && prediction.result.status == swl::Status::Error,
                   "tenant %u key predicted causes 0x%x (%s), expected 0x%x alone", tenant, prediction.err_causes,
                   swl::to_string(prediction.result).c_str(), cause);
  }

  // The credit tenant's counter at 65,535 exactly, which is no overflow
  b.credits.grant(credit_tenant, 65535);
  b.env.wait_until([&b] { return b.credits.idle(); }, 4000, "credit transfers");
  b.read(swl::reg::kErrStatus, 0u, false, "ERR_STATUS after programming");
  b.read(swl::reg::kErrTenant, 0u, false, "ERR_TENANT after programming");

  Route doomed = b.tables->routes().front();
  for (const Route& route : b.tables->routes()) {
    if (route.tenant == update_tenant) doomed = route;
  }
  auto bad_opcode = [&](unsigned tenant) {
    UpdateCommand command = u.software->epoch_switch(0);
    command.op = 0;
    command.tenant = tenant;
    return command;
  };
  auto raise = [&](uint32_t cause, bool by_read = false) -> unsigned {
    switch (cause) {
      case swl::kErrCreditOverflow:
        b.credits.push(credit_tenant, 1);
        b.env.wait_until([&b] { return b.credits.idle(); }, 100, "saturating credit transfer");
        return credit_tenant;
      case swl::kErrReadResp:
        u.lookup(read_tenant, 0, read_key.key, "lookup with a read error");
        return read_tenant;
      case swl::kErrOverflowWindow:
        u.lookup(window_tenant, 1, window_key.key, "lookup with an overflow pointer past the window");
        return window_tenant;
      case swl::kErrDrainDone:
        u.run(u.software->epoch_switch(drain_tenant));
        wait_drain(u, drain_tenant);
        return drain_tenant;
      case swl::kErrUpdate:
        if (by_read) {
          // A command's read error is no lookup read error
          const uint64_t primary = u.primary(doomed) << 6;
          u.memory.mark_error(primary);
          u.model->memory().mark_error(primary);
          auto response = u.run(u.remove(doomed));
          if (response) u.expect(*response, UpdateStatus::ReadResp, UpdateStep::PrimaryRead, "DELETE with a read error");
          u.memory.clear_error(primary);
          u.model->memory().clear_error(primary);
        } else {
          u.run(bad_opcode(update_tenant));
        }
        return update_tenant;
      default:
        b.send(b.request(absent_tenant, 1, swl::random_key(1, u.rng)));
        b.env.wait_until([&b] { return b.lookups.idle(); }, 1000, "request of an absent tenant");
        return absent_tenant;
    }
  };

  // Each cause alone
  std::vector<uint32_t> causes = {swl::kErrCreditOverflow, swl::kErrReadResp, swl::kErrOverflowWindow,
                                  swl::kErrDrainDone, swl::kErrUpdate};
  if (tenants < 16) causes.push_back(swl::kErrBadTenant);
  auto alone = [&](uint32_t cause, unsigned tenant, const std::string& name) {
    b.env.run(64);
    b.read(swl::reg::kErrStatus, cause, false, name + " alone");
    b.read(swl::reg::kErrStatus, cause, false, name + " read a second time");
    b.read(swl::reg::kErrTenant, tenant, false, name + ": ERR_TENANT");
    expect_irq(b, false, "for " + name + " with IRQ_MASK clear");
    b.write(swl::reg::kIrqMask, kEveryCause & ~cause, false, "IRQ_MASK without " + name);
    expect_irq(b, false, "for " + name + " with every other cause unmasked");
    b.write(swl::reg::kIrqMask, cause, false, "IRQ_MASK of " + name);
    expect_irq(b, true, "for " + name + " unmasked");
    b.write(swl::reg::kErrStatus, ~cause, false, "clear of every other bit");
    b.read(swl::reg::kErrStatus, cause, false, name + " after a clear of every other bit and the reserved bits");
    b.write(swl::reg::kErrStatus, 0, false, "clear of nothing");
    b.read(swl::reg::kErrStatus, cause, false, name + " after a write of zero");
    expect_irq(b, true, "for " + name + " after clears of other bits");
    b.write(swl::reg::kErrStatus, cause, false, "clear of " + name);
    b.read(swl::reg::kErrStatus, 0u, false, name + " after its clear");
    expect_irq(b, false, "after the clear of " + name);
    b.read(swl::reg::kErrTenant, tenant, false, name + ": ERR_TENANT after the clear");
    b.write(swl::reg::kIrqMask, 0, false, "IRQ_MASK clear");
  };
  for (uint32_t cause : causes) {
    unsigned tenant = raise(cause);
    alone(cause, tenant, cause_name(cause));
  }
  alone(swl::kErrUpdate, raise(swl::kErrUpdate, true), "UPDATE from a command read error");
  if (tenants < 16) {
    u.run(bad_opcode(tenants + 2));
    alone(swl::kErrUpdate, tenants + 2, "UPDATE of a command of an absent tenant");
  }

  // Every cause at once, cleared one at a time in a random order
  std::vector<uint32_t> order = causes;
  std::shuffle(order.begin(), order.end(), u.rng);
  unsigned last_tenant = 0;
  for (uint32_t cause : order) last_tenant = raise(cause);
  b.env.run(64);
  uint32_t remaining = 0;
  for (uint32_t cause : causes) remaining |= cause;
  b.read(swl::reg::kErrStatus, remaining, false, "every cause");
  b.read(swl::reg::kErrTenant, last_tenant, false, "ERR_TENANT after every cause");
  std::shuffle(order.begin(), order.end(), u.rng);
  for (uint32_t cause : order) {
    b.write(swl::reg::kIrqMask, cause, false, "IRQ_MASK of one cause");
    expect_irq(b, true, "before the clear of " + cause_name(cause) + " among others");
    b.write(swl::reg::kErrStatus, cause, false, "clear of one cause");
    remaining &= ~cause;
    b.read(swl::reg::kErrStatus, remaining, false, "after the clear of " + cause_name(cause));
    expect_irq(b, false, "after the clear of " + cause_name(cause) + " among others");
  }
  b.write(swl::reg::kIrqMask, 0, false, "IRQ_MASK clear");
  b.read(swl::reg::kErrTenant, last_tenant, false, "ERR_TENANT after every clear");

  // UPDATE cleared while a saturating credit transfer arrives, the transfer
  // at every offset from 12 cycles before the clear's first access cycle to
  // 12 cycles after it
  int low = 1000;
  int high = -1000;
  for (int offset = -12; offset <= 12; offset++) {
    u.run(bad_opcode(update_tenant));
    b.env.run(32);
    b.read(swl::reg::kErrStatus, swl::kErrUpdate, false, "UPDATE before its clear");
    if (!b.credits.idle() || !b.apb.idle()) b.checks.fail("credit or APB port busy before a timed clear");
    uint64_t first_access = 0;
    uint64_t transfer = 0;
    ApbOp clear;
    clear.write = true;
    clear.address = swl::reg::kErrStatus;
    clear.data = swl::kErrUpdate;
    clear.expect_error = false;
    clear.what = "clear of UPDATE beside a credit overflow";
    clear.done = [&](bool, uint32_t) { first_access = b.env.cycle() - 1; };
    const uint64_t transfers = b.credits.transfers;
    for (int step = 0; step < 40; step++) {
      if (step == 12) b.apb.push(clear);
      if (step == 13 + offset) b.credits.push(credit_tenant, 1);
      b.env.step();
      if (!transfer && b.credits.transfers != transfers) transfer = b.env.cycle() - 1;
    }
    const int measured = static_cast<int>(transfer) - static_cast<int>(first_access);
    low = std::min(low, measured);
    high = std::max(high, measured);
    b.env.run(64);
    b.read(swl::reg::kErrStatus, swl::kErrCreditOverflow, false,
           "CREDIT_OVERFLOW arriving " + std::to_string(measured) + " cycles after the first access cycle of a "
           "clear of UPDATE");
    b.read(swl::reg::kErrTenant, credit_tenant, false, "ERR_TENANT after the timed credit overflow");
    b.write(swl::reg::kErrStatus, swl::kErrCreditOverflow, false, "clear of CREDIT_OVERFLOW");
  }
  b.checks.note("credit transfers from %d to %d cycles after the first access cycle of a clear of UPDATE", low, high);

  // CREDIT_OVERFLOW cleared while a refused command retires, the command
  // offered from 40 cycles before the clear to 23 cycles after it
  int response_low = 1000;
  int response_high = -1000;
  for (int delay = 0; delay < 64; delay++) {
    raise(swl::kErrCreditOverflow);
    b.env.run(32);
    b.read(swl::reg::kErrStatus, swl::kErrCreditOverflow, false, "CREDIT_OVERFLOW before its clear");
    uint64_t first_access = 0;
    uint64_t response = 0;
    ApbOp clear;
    clear.write = true;
    clear.address = swl::reg::kErrStatus;
    clear.data = swl::kErrCreditOverflow;
    clear.expect_error = false;
    clear.what = "clear of CREDIT_OVERFLOW beside a refused command";
    clear.done = [&](bool, uint32_t) { first_access = b.env.cycle() - 1; };
    u.on_response = [&](const UpdateResponse&, const UpdateCommand&) { response = b.env.cycle(); };
    for (int step = 0; step < 160; step++) {
      if (step == 40) b.apb.push(clear);
      if (step == delay) u.send(bad_opcode(update_tenant));
      b.env.step();
    }
    u.on_response = nullptr;
    u.wait_responses();
    const int measured = static_cast<int>(response) - static_cast<int>(first_access);
    response_low = std::min(response_low, measured);
    response_high = std::max(response_high, measured);
    b.env.run(64);
    b.read(swl::reg::kErrStatus, swl::kErrUpdate, false,
           "UPDATE of a command answered " + std::to_string(measured) + " cycles after the first access cycle of "
           "a clear of CREDIT_OVERFLOW");
    b.read(swl::reg::kErrTenant, update_tenant, false, "ERR_TENANT after the timed refusal");
    b.write(swl::reg::kErrStatus, swl::kErrUpdate, false, "clear of UPDATE");
  }
  b.checks.note("refused commands answered from %d to %d cycles after the first access cycle of a clear of "
                "CREDIT_OVERFLOW", response_low, response_high);
  b.checks.check(response_low < -4 && response_high > 4, "timed clears cover only %d to %d cycles around the response",
                 response_low, response_high);

  b.read(swl::reg::kErrStatus, 0u, false, "ERR_STATUS at the end");
  u.expected_errors = 0;
  u.drain_done_expected = false;
  u.finish();
}

namespace {

// A key whose longest slot is no candidate yet, with the filter word and bits
// that would make it one
struct SlotProbe {
  Key key;
  unsigned word = 0;
  uint64_t mask = 0;
};

SlotProbe slot_probe(Updates& u, unsigned tenant, unsigned family) {
  const swl::TenantConfig& tc = u.b.config.tenant[tenant];
  const swl::FamilyConfig& fc = tc.bank[tc.active_bank & 1].family[family];
  SlotProbe probe;
  for (unsigned attempt = 0; attempt < 1000; attempt++) {
    probe.key = swl::random_key(family, u.rng);
    const uint64_t hash = swl::lpm_hash(u.b.config.matrix, probe.key, fc.lengths[0], family, fc.salt);
    const swl::FilterProbe position = swl::filter_probe(hash, fc);
    probe.word = position.word;
    probe.mask = position.mask();
    if ((u.model->filters().word(0, position.word) & probe.mask) != probe.mask) return probe;
  }
  u.b.checks.fail("no key of tenant %u without a candidate at slot 0", tenant);
  return probe;
}

}  // namespace

// The checks at a command's start with several rows failing at once, where
// the first row decides, and with fields that a row does not name for the
// operation, which must not refuse it: spares of DELETEs, route fields of
// FILTER_WRITE and EPOCH_SWITCH, filter words of commands without
// filter_valid. Spares in the shadow bank's tables and at the window's
// edges. A filter word carried without filter_valid, or by a switch, must not
// be written, and a FILTER_WRITE without filter_valid must be.
void test_update_check_rows(Bench& b) {
  Updates u(b);
  swl::Config config = swl::random_config(b.build, u.rng(), update_options(b, 4));
  const unsigned tenant = 1 % b.tenants();
  const unsigned switcher = 2 % b.tenants();

  // Tenant 1's shadow bank has its IPv4 table in the upper half of the
  // window and no IPv6 slot, with its IPv6 table above the IPv4 one
  swl::BankConfig& shadow = config.tenant[tenant].bank[1];
  const uint64_t upper = config.tenant[tenant].window_base + (uint64_t{1} << (config.tenant[tenant].window_log2 - 1));
  shadow.family[0].table_base = upper;
  shadow.family[1].lengths.fill(swl::kLenUnused);
  shadow.family[1].table_base = upper + (uint64_t{64} << shadow.family[0].table_log2);
  u.start(config);
  add_initial_routes(b, 4, u.rng);
  u.take_tables();
  measure_memory(b);

  const swl::TenantConfig& tc = b.config.tenant[tenant];
  const swl::FamilyConfig& v4 = tc.bank[0].family[0];
  const uint64_t window_first = tc.window_base >> 6;
  const uint64_t window_last = ((tc.window_base + (uint64_t{1} << tc.window_log2)) >> 6) - 1;
  const unsigned outside_word = (v4.region_base + (1u << v4.region_log2)) % b.params.bank_words;
  const uint64_t active_table = (v4.table_base >> 6) + 1;
  const uint64_t shadow_v4_table = (tc.bank[1].family[0].table_base >> 6) + 3;
  const uint64_t shadow_v6_table = (tc.bank[1].family[1].table_base >> 6) + 5;

  std::vector<Route> present;
  for (const Route& route : b.tables->routes()) {
    if (route.tenant == tenant && u.model->route(tenant, route.family, route.length, route.prefix)) {
      present.push_back(route);
    }
  }
  if (!b.checks.check(present.size() >= 3, "tenant %u has %zu routes", tenant, present.size())) return;

  auto expect = [&](const UpdateCommand& command, UpdateStatus status, UpdateStep step, const char* what) {
    auto response = u.run(command);
    if (response) u.expect(*response, status, step, what);
  };
  auto fresh_add = [&](unsigned family) {
    UpdateCommand command = u.add(swl::random_route(b.config, tenant, family, u.rng));
    command.spare_valid = false;
    return command;
  };
  auto garbage = [&](UpdateCommand command) {
    command.prefix = swl::random_key(1, u.rng);
    command.length = 200;
    command.nexthop = 0xABCDEF;
    command.bucket = window_last + 1;
    command.spare_valid = true;
    command.spare_bucket = window_first - 1;
    return command;
  };

  // Several rows failing, the first one decides
  UpdateCommand command = fresh_add(0);
  command.length = 33;
  command.bucket = window_last + 1;
  expect(command, UpdateStatus::Config, UpdateStep::Check, "ADD with length 33 and a bucket past the window");
  command = u.remove(swl::random_route(b.config, tenant, 1, u.rng));
  command.length = 129;
  command.bucket = window_first - 1;
  command.filter_valid = true;
  command.filter_word = outside_word;
  expect(command, UpdateStatus::Config, UpdateStep::Check, "DELETE with length 129, a bucket below the window and a "
         "filter word outside the regions");
  command = fresh_add(0);
  command.bucket = window_last + 1;
  command.spare_valid = true;
  command.spare_bucket = window_last + 1;
  command.filter_valid = true;
  command.filter_word = outside_word;
  expect(command, UpdateStatus::Window, UpdateStep::Check, "ADD with its bucket, spare and filter word outside");
  command = fresh_add(0);
  command.spare_valid = true;
  command.spare_bucket = active_table;
  command.filter_valid = true;
  command.filter_word = outside_word;
  expect(command, UpdateStatus::Spare, UpdateStep::Check, "ADD with a spare in a table and a filter word outside");
  command = garbage(fresh_add(0));
  command.op = 6;
  command.filter_valid = true;
  command.filter_word = outside_word;
  expect(command, UpdateStatus::Opcode, UpdateStep::Check, "opcode 6 with every other field wrong");

  // Spares at the window's edges and in the shadow bank's tables
  command = fresh_add(0);
  command.spare_valid = true;
  command.spare_bucket = window_first - 1;
  expect(command, UpdateStatus::Spare, UpdateStep::Check, "ADD with a spare one bucket below the window");
  command = fresh_add(1);
  command.spare_valid = true;
  command.spare_bucket = shadow_v4_table;
  expect(command, UpdateStatus::Spare, UpdateStep::Check, "ADD with a spare in the shadow bank's IPv4 table");
  command = fresh_add(1);
  command.spare_valid = true;
  command.spare_bucket = shadow_v6_table;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "ADD with a spare in a table of a family without slots");
  command = fresh_add(0);
  command.spare_valid = true;
  command.spare_bucket = window_last;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "ADD with a spare in the last bucket of the window");

  // Buckets at the window's edges are in the window
  command = fresh_add(0);
  command.bucket = window_last;
  if (!u.model->memory().contains(window_last << 6)) {
    expect(command, UpdateStatus::Full, UpdateStep::Check, "ADD into the unwritten last bucket of the window");
  }
  command = u.remove(swl::random_route(b.config, tenant, 0, u.rng));
  command.bucket = window_first;
  command.filter_valid = false;
  expect(command, UpdateStatus::NotFound, UpdateStep::Check, "DELETE of an absent route in the first bucket of the "
         "window");

  // Spares of DELETEs are no spares
  command = u.remove(present[0]);
  command.spare_valid = true;
  command.spare_bucket = window_last + 1;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "DELETE with a spare outside the window");
  command = u.remove(present[1]);
  command.spare_valid = true;
  command.spare_bucket = active_table;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "DELETE with a spare in a table");

  // Filter words without filter_valid are neither checked nor written
  command = fresh_add(0);
  command.filter_valid = false;
  command.filter_bank = 31;
  command.filter_word = outside_word;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "ADD with a filter word outside the regions, not valid");
  command = u.remove(swl::random_route(b.config, tenant, 1, u.rng));
  command.filter_valid = false;
  command.filter_word = outside_word;
  expect(command, UpdateStatus::NotFound, UpdateStep::Check, "DELETE with a filter word outside the regions, not "
         "valid");
  SlotProbe unwritten = slot_probe(u, tenant, 0);
  command = fresh_add(0);
  command.filter_valid = false;
  command.filter_bank = 0;
  command.filter_word = unwritten.word;
  command.filter_data = u.model->filters().word(0, unwritten.word) | unwritten.mask;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "ADD carrying a filter word, not valid");
  u.lookup(tenant, 0, unwritten.key, "key of the word an ADD carried without filter_valid");

  // FILTER_WRITE ignores filter_valid and every route field, but not its
  // own check
  SlotProbe written = slot_probe(u, tenant, 0);
  command = garbage(u.software->filter_write(tenant, 0, 0, written.word,
                                             u.model->filters().word(0, written.word) | written.mask));
  command.filter_valid = false;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "FILTER_WRITE with filter_valid clear and every route field "
         "wrong");
  u.lookup(tenant, 0, written.key, "key of the word a FILTER_WRITE wrote without filter_valid");
  command = u.software->filter_write(tenant, 0, 0, outside_word, 0);
  command.filter_valid = false;
  expect(command, UpdateStatus::FilterRegion, UpdateStep::Check, "FILTER_WRITE outside the regions with filter_valid "
         "clear");

  // EPOCH_SWITCH ignores every other field and writes no filter word
  SlotProbe switched = slot_probe(u, switcher, 0);
  command = garbage(u.software->epoch_switch(switcher));
  command.filter_valid = true;
  command.filter_bank = 0;
  command.filter_word = switched.word;
  command.filter_data = u.model->filters().word(0, switched.word) | switched.mask;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "EPOCH_SWITCH with a filter word and every route field wrong");
  wait_drain(u, switcher);
  u.lookup(switcher, 0, switched.key, "key of the word an EPOCH_SWITCH carried");
  command = garbage(u.software->epoch_switch(switcher));
  command.filter_valid = true;
  command.filter_word = outside_word;
  command.filter_bank = 31;
  expect(command, UpdateStatus::Ok, UpdateStep::None, "EPOCH_SWITCH with a filter word outside the regions");
  wait_drain(u, switcher);

  // The routes left behind are found
  for (const Route& route : present) {
    u.lookup(route.tenant, route.family, swl::random_key_under(route, u.rng), "key under a route of the start");
  }
  u.finish();
}

namespace {

std::array<uint64_t, swl::kStatCount> tenant_counters(Bench& b, unsigned tenant) {
  std::array<uint64_t, swl::kStatCount> values{};
  for (unsigned counter = 0; counter < swl::kStatCount; counter++) {
    values[counter] = b.read_counter(tenant, static_cast<swl::Stat>(counter));
  }
  return values;
}

void expect_counters(Bench& b, unsigned tenant, const std::array<uint64_t, swl::kStatCount>& want,
                     const std::string& when) {
  const std::array<uint64_t, swl::kStatCount> got = tenant_counters(b, tenant);
  for (unsigned counter = 0; counter < swl::kStatCount; counter++) {
    b.checks.check(got[counter] == want[counter], "tenant %u %s counter %llu %s, expected %llu", tenant,
                   swl::to_string(static_cast<swl::Stat>(counter)), static_cast<unsigned long long>(got[counter]),
                   when.c_str(), static_cast<unsigned long long>(want[counter]));
  }
}

}  // namespace

// What the statistics count. A tenant whose result waits for a credit gets
// none from transfers naming any other tenant number, absent ones included,
// and keeps its credit stall; requests of absent tenants reach no counter
// and no context. Update commands of every kind, with the engine's bucket
// reads, a read error, FILTER_WRITE admission slots and a switch, leave every
// counter at zero. Serial lookups between commands, disabled ones included,
// are counted exactly against the model, and lookups beside commands are
// counted exactly with the reads that are not the commands' own.
void test_statistics_scope(Bench& b) {
  Updates u(b);
  u.start(swl::random_config(b.build, u.rng(), update_options(b, 4)));
  add_initial_routes(b, 6, u.rng);
  const unsigned tenants = b.tenants();
  const unsigned waiting = 1 % tenants;
  u.starved[waiting] = true;
  u.take_tables();
  stress_memory(b);
  std::vector<Route> live;
  for (const Route& route : b.tables->routes()) {
    if (u.model->route(route.tenant, route.family, route.length, route.prefix)) live.push_back(route);
  }
  auto key_of = [&](unsigned tenant, unsigned family) {
    std::vector<const Route*> under;
    for (const Route& route : live) {
      if (route.tenant == tenant && route.family == family) under.push_back(&route);
    }
    if (under.empty() || u.rng() % 4 == 0) return swl::random_key(family, u.rng);
    return swl::random_key_under(*under[u.rng() % under.size()], u.rng);
  };

  // A result that waits for a credit while every other tenant number gets
  // credits
  const uint64_t received = b.results.received;
  b.send(u.request(waiting, 0, key_of(waiting, 0)));
  b.env.wait_until([&b] { return b.lookups.idle() && b.memory.idle(); }, 20000, "lookup of the waiting tenant");
  b.env.run(200);
  for (unsigned other = 0; other < 16; other++) {
    if (other != waiting) b.credits.push(other, 255);
  }
  b.env.wait_until([&b] { return b.credits.idle(); }, 1000, "credit transfers to other tenants");
  b.env.run(300);
  b.checks.check(b.results.received == received, "%llu results of a tenant without credits after transfers to "
                 "every other tenant number", static_cast<unsigned long long>(b.results.received - received));
  const uint16_t stall_address = swl::reg::stat(waiting, swl::reg::kStatCreditStalls);
  const uint32_t stall_a = b.read(stall_address, {}, false, "CREDIT_STALL LO");
  const uint64_t cycle_a = b.env.cycle();
  b.env.run(200);
  const uint32_t stall_b = b.read(stall_address, {}, false, "CREDIT_STALL LO");
  const uint64_t cycle_b = b.env.cycle();
  b.checks.check(stall_b - stall_a == cycle_b - cycle_a, "tenant %u credit stalls rose by %u in %llu cycles while "
                 "its result waited", waiting, stall_b - stall_a, static_cast<unsigned long long>(cycle_b - cycle_a));

  // Requests of absent tenants
  if (tenants < 16) {
    std::vector<std::array<uint64_t, swl::kStatCount>> before;
    std::vector<uint32_t> charged;
    for (unsigned t = 0; t < tenants; t++) {
      before.push_back(tenant_counters(b, t));
      charged.push_back(b.read(swl::reg::tenant(t, swl::reg::kCharged), {}, false, "CHARGED"));
    }
    const uint32_t shared = b.read(swl::reg::kSharedInUse, {}, false, "SHARED_IN_USE");
    for (unsigned absent = tenants; absent < 16; absent++) {
      for (unsigned family = 0; family < 2; family++) b.send(u.request(absent, family, swl::random_key(family, u.rng)));
    }
    b.env.wait_until([&b] { return b.lookups.idle(); }, 2000, "requests of absent tenants");
    b.env.run(200);
    const uint64_t stall_cycles = b.env.cycle();
    for (unsigned t = 0; t < tenants; t++) {
      std::array<uint64_t, swl::kStatCount> want = before[t];
      const std::array<uint64_t, swl::kStatCount> got = tenant_counters(b, t);
      // The waiting tenant's credit stall goes on counting
      if (t == waiting) want[static_cast<unsigned>(swl::Stat::CreditStalls)] =
                            got[static_cast<unsigned>(swl::Stat::CreditStalls)];
      for (unsigned counter = 0; counter < swl::kStatCount; counter++) {
        b.checks.check(got[counter] == want[counter], "tenant %u %s counter went from %llu to %llu beside requests "
                       "of absent tenants", t, swl::to_string(static_cast<swl::Stat>(counter)),
                       static_cast<unsigned long long>(before[t][counter]),
                       static_cast<unsigned long long>(got[counter]));
      }
      b.read(swl::reg::tenant(t, swl::reg::kCharged), charged[t], false, "CHARGED beside requests of absent tenants");
    }
    b.read(swl::reg::kSharedInUse, shared, false, "SHARED_IN_USE beside requests of absent tenants");
    b.checks.check(b.results.received == received, "result after requests of absent tenants");
    b.checks.note("requests of absent tenants checked %llu cycles into the stall",
                  static_cast<unsigned long long>(stall_cycles - cycle_a));
  }

  // Its own credit lets the result go
  b.credits.push(waiting, 1);
  b.env.wait_until([&] { return b.results.received == received + 1; }, 2000, "result after its own credit");
  u.starved[waiting] = false;
  b.env.run(200);
  for (unsigned t = 0; t < tenants; t++) b.write(swl::reg::stat(t, swl::reg::kStatClear), 1, false, "STAT_CLEAR");
  const std::array<uint64_t, swl::kStatCount> zero{};
  for (unsigned t = 0; t < tenants; t++) expect_counters(b, t, zero, "after the clear");

  // Commands of every kind and no lookup
  const unsigned switcher = 0;
  for (unsigned t = 0; t < tenants; t++) {
    const unsigned family = t % 2;
    Route added = swl::random_route(b.config, t, family, u.rng);
    u.send(u.add(added));
    live.push_back(added);
    for (Route& route : live) {
      if (route.tenant != t || &route == &live.back()) continue;
      route.nexthop ^= 0x5A5A5;
      u.send(u.add(route));
      break;
    }
    u.send(u.remove(swl::random_route(b.config, t, family ^ 1, u.rng)));
    const swl::FamilyConfig& fc = b.config.tenant[t].bank[b.config.tenant[t].active_bank].family[family];
    u.send(u.software->filter_write(t, family, 0, fc.region_base, u.software->word(0, fc.region_base)));
    UpdateCommand bad = u.software->epoch_switch(t);
    bad.op = 7;
    u.send(bad);
  }
  u.wait_responses();
  {
    const Route& victim = live.front();
    const uint64_t primary = u.primary(victim) << 6;
    u.memory.mark_error(primary);
    u.model->memory().mark_error(primary);
    auto response = u.run(u.remove(victim));
    if (response) u.expect(*response, UpdateStatus::ReadResp, UpdateStep::PrimaryRead, "DELETE with a read error");
    u.memory.clear_error(primary);
    u.model->memory().clear_error(primary);
  }
  u.run(u.software->epoch_switch(switcher));
  wait_drain(u, switcher);
  for (unsigned i = 0; i < 4 * tenants; i++) u.send(random_update(u, live));
  u.wait_responses();
  u.drain();
  for (unsigned t = 0; t < tenants; t++) expect_counters(b, t, zero, "after update commands alone");

  // Serial lookups between serial commands, one tenant disabled
  const unsigned disabled = tenants - 1;
  set_enable(b, disabled, false, "disable the last tenant");
  std::vector<std::array<uint64_t, swl::kStatCount>> want(tenants, zero);
  for (unsigned i = 0; i < 12 * tenants; i++) {
    const unsigned t = i % tenants;
    const unsigned family = (i / tenants) % 2;
    const Key key = key_of(t, family);
    LookupRequest request;
    request.key = key;
    request.tenant = t;
    request.family = family;
    const swl::Prediction prediction = swl::predict(b.config, u.model->filters(), u.model->memory(), request);
    want[t][static_cast<unsigned>(swl::Stat::Lookups)]++;
    want[t][static_cast<unsigned>(swl::Stat::Reads)] += prediction.reads.size();
    want[t][static_cast<unsigned>(swl::Stat::FpReads)] += swl::false_positive_reads(prediction);
    u.lookup(t, family, key, "serial lookup between commands");
    if (i % 3 == 0) u.run(random_update(u, live, disabled));
    if (i % 7 == 0) {
      const swl::FamilyConfig& fc = b.config.tenant[t].bank[b.config.tenant[t].active_bank].family[family];
      const unsigned word = fc.region_base + static_cast<unsigned>(u.rng() % (1u << fc.region_log2));
      u.run(u.software->filter_write(t, family, 0, word, u.software->word(0, word)));
    }
  }
  uint64_t reads = 0;
  for (unsigned t = 0; t < tenants; t++) {
    expect_counters(b, t, want[t], "after serial lookups");
    reads += want[t][static_cast<unsigned>(swl::Stat::Reads)];
  }
  b.checks.note("%llu reads of %u serial lookups beside %zu commands", static_cast<unsigned long long>(reads),
                12 * tenants, u.sent.size());

  // Lookups and commands at once. The ARs in a tenant's window less the
  // reads of its commands' plans are its lookups' reads.
  for (unsigned t = 0; t < tenants; t++) b.write(swl::reg::stat(t, swl::reg::kStatClear), 1, false, "STAT_CLEAR");
  const std::vector<uint64_t> reads_before = u.reads_seen;
  const size_t plans_before = u.board->plans().size();
  std::vector<uint64_t> accepted(tenants, 0);
  u.on_accept = [&](const LookupRequest& request, uint64_t) {
    if (request.tenant < tenants) accepted[request.tenant]++;
  };
  b.lookups.gap = 0.3;
  std::vector<Route> targets = live;
  for (unsigned i = 0; i < 60 * tenants; i++) {
    const Route& route = targets[u.rng() % targets.size()];
    b.send(u.request(route.tenant, route.family, u.rng() % 4 ? swl::random_key_under(route, u.rng)
                                                             : swl::random_key(route.family, u.rng)));
    if (i % 4 == 0) u.send(random_update(u, live, disabled));
  }
  u.wait_responses();
  u.drain();
  u.on_accept = nullptr;
  std::vector<uint64_t> command_reads(tenants, 0);
  for (size_t i = plans_before; i < u.board->plans().size(); i++) {
    for (uint64_t address : u.board->plans()[i].reads) {
      const int owner = swl::tenant_of_address(b.config, address);
      if (owner >= 0) command_reads[static_cast<unsigned>(owner)]++;
    }
  }
  for (unsigned t = 0; t < tenants; t++) {
    const std::array<uint64_t, swl::kStatCount> got = tenant_counters(b, t);
    const uint64_t lookup_reads = u.reads_seen[t] - reads_before[t] - command_reads[t];
    b.checks.check(got[0] == accepted[t], "tenant %u LOOKUPS %llu beside commands, %llu accepted", t,
                   static_cast<unsigned long long>(got[0]), static_cast<unsigned long long>(accepted[t]));
    b.checks.check(got[1] == lookup_reads, "tenant %u READS %llu beside commands, %llu ARs of its lookups", t,
                   static_cast<unsigned long long>(got[1]), static_cast<unsigned long long>(lookup_reads));
    b.checks.check(got[2] <= got[1], "tenant %u FP_READS %llu above READS %llu", t,
                   static_cast<unsigned long long>(got[2]), static_cast<unsigned long long>(got[1]));
  }
  u.finish();
}
