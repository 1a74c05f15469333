// Flow table harness tests of slot turns, stream holds and the APB reset edge
#include "flow_turn_tests.h"

#include <algorithm>
#include <set>

namespace swl::flow {

namespace {

void bring_up(FlowEnv& env, unsigned tenants) {
  env.wait_ready();
  env.random_matrices();
  for (unsigned t = 0; t < tenants && t < env.params.tenants; t++) env.enable_tenant(t);
}

// Steps until done, for at most limit cycles; false when the limit ran out
bool run_until(FlowEnv& env, const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t i = 0; i < limit && !done(); i++) env.step();
  return done();
}

std::vector<Key> insert_keys(FlowEnv& env, unsigned tenant, unsigned count) {
  std::vector<Key> keys;
  for (unsigned k = 0; k < count; k++) {
    keys.push_back(random_key(env.rng()));
    env.command(OpInsert, tenant, keys.back(), 0x1000 + k);
  }
  env.drain();
  return keys;
}

void aging_on(FlowEnv& env, unsigned interval) {
  env.write(reg::kSweepInterval, interval);
  env.write(reg::kCtrl, 1);
}

// Weight share

// Lookups of every tenant and UPDATEs of keys that are never inserted, so
// that every command is one pass answered NOT_FOUND
struct Backlog {
  FlowEnv& env;
  std::vector<Key> keys;
  bool lookups = false;
  bool commands = false;
  uint64_t next_lookup = 0;
  uint64_t next_command = 0;

  explicit Backlog(FlowEnv& e) : env(e) {
    for (unsigned k = 0; k < 61; k++) keys.push_back(random_key(env.rng()));
  }

  void install() {
    env.tick = [this] {
      while (lookups && env.lookups_waiting() < kIngressDepth) {
        uint64_t n = next_lookup++;
        env.lookup(static_cast<unsigned>(n % env.params.tenants), keys[n % keys.size()]);
      }
      while (commands && env.commands_waiting() < kCmdQueueDepth) {
        uint64_t n = next_command++;
        env.command(OpUpdate, static_cast<unsigned>(n % env.params.tenants), keys[(7 * n) % keys.size()], n);
      }
    };
  }
};

struct Rates {
  double commands;
  double lookups;
};

Rates measure(FlowEnv& env, uint64_t cycles) {
  uint64_t responses = env.responses_seen;
  uint64_t lookups = env.lookups_accepted;
  env.run(cycles);
  return {double(env.responses_seen - responses) / cycles, double(env.lookups_accepted - lookups) / cycles};
}

bool within(double seen, double expected, double tolerance) {
  return seen >= expected * (1 - tolerance) && seen <= expected * (1 + tolerance);
}

void cmd_weight_share(FlowEnv& env) {
  bring_up(env, env.params.tenants);
  Backlog backlog(env);
  backlog.commands = true;
  backlog.install();
  env.run(1000);
  double alone = measure(env, 20000).commands;
  env.checks.note("UPDATEs of absent keys with no lookups: %.3f a cycle", alone);

  backlog.lookups = true;
  const std::vector<std::pair<unsigned, unsigned>> weights = {{8, 8},     {16, 17},   {64, 64},
                                                              {128, 128}, {200, 200}, {255, 255}};
  for (const auto& [lookup_weight, cmd_weight] : weights) {
    env.write(reg::kWeights, lookup_weight | cmd_weight << 8);
    unsigned round = lookup_weight + cmd_weight;
    env.run(4 * round + 1000);
    Rates rates = measure(env, std::max(20000u, 80 * round));
    double expected = std::min(double(cmd_weight) / round, alone);
    env.checks.note("WEIGHTS %u/%u: %.3f commands and %.3f lookups a cycle, expected %.3f and %.3f", lookup_weight,
                    cmd_weight, rates.commands, rates.lookups, expected, 1 - expected);
    env.checks.check(within(rates.commands, expected, 0.05),
                     "WEIGHTS %u/%u: %.3f commands a cycle with both sides backlogged, expected %.3f within 5%%",
                     lookup_weight, cmd_weight, rates.commands, expected);
    env.checks.check(within(rates.lookups, 1 - expected, 0.05),
                     "WEIGHTS %u/%u: %.3f lookups a cycle with both sides backlogged, expected %.3f within 5%%",
                     lookup_weight, cmd_weight, rates.lookups, 1 - expected);
  }
  env.tick = nullptr;
  env.drain();
}

// Stream holds

// INSERTs of new keys on a nearly empty table, at the rate target of one per
// 16 cycles, plus time for the pipeline and for a removal's turn
uint64_t insert_bound(unsigned count) { return 16ull * count + 256; }

// Tenant 0's entries age out after one sweep and tenant 1's are kept. The
// event stream's removals of tenant 0's keys are recorded.
struct IdleEntries {
  FlowEnv& env;
  std::vector<Key> keys;
  std::set<Key> removed;
  unsigned repeated = 0;

  IdleEntries(FlowEnv& e, unsigned count) : env(e) {
    bring_up(env, 2);
    env.write(reg::tenant(0, reg::kAgeLimit), 1);
    env.write(reg::tenant(1, reg::kAgeLimit), 0);
    keys = insert_keys(env, 0, count);
    env.on_event = [this](const Event& event) {
      if (event.tenant == 0 && !removed.insert(event.key).second) repeated++;
    };
  }
  ~IdleEntries() { env.on_event = nullptr; }

  void check_reported() {
    env.checks.check(removed.size() == keys.size() && repeated == 0,
                     "%zu of %zu idle entries reported, %u reported twice", removed.size(), keys.size(), repeated);
  }
};

// Tenant 0's idle entries wait for a held event stream; tenant 1's commands
// must still be answered
void event_hold_commands(FlowEnv& env) {
  IdleEntries idle(env, 60);

  env.event_ready_rate = 0;
  aging_on(env, 4);
  uint64_t sweep = env.model.sweep_cycles();
  bool waiting = run_until(env, [&] { return env.pins().event_valid; }, 2 * sweep + 1024);
  env.checks.check(waiting, "no removal offered on the event stream within two sweeps of AGE_LIMIT 1");
  env.run(3000);

  // Commands while a removal waits
  uint64_t answered = env.responses_seen;
  for (unsigned k = 0; k < 12; k++) env.command(OpInsert, 1, random_key(env.rng()), 0x2000 + k);
  uint64_t offered = env.cycle();
  bool all = run_until(env, [&] { return env.responses_seen - answered >= 12; }, insert_bound(12));
  env.checks.note("%llu of 12 INSERTs answered in %llu cycles with the event stream held",
                  static_cast<unsigned long long>(env.responses_seen - answered),
                  static_cast<unsigned long long>(env.cycle() - offered));
  env.checks.check(all, "%llu of 12 INSERTs of tenant 1 answered within %llu cycles while the event stream was held",
                   static_cast<unsigned long long>(env.responses_seen - answered),
                   static_cast<unsigned long long>(insert_bound(12)));

  // Release
  env.event_ready_rate = 1;
  uint64_t released = env.cycle();
  bool empty = run_until(env, [&] { return env.model.entries(0) == 0; }, 4 * sweep);
  env.checks.check(empty, "tenant 0 holds %u of its 60 idle entries %llu cycles after the event stream was released",
                   env.model.entries(0), static_cast<unsigned long long>(env.cycle() - released));
  env.drain();
  idle.check_reported();
  env.checks.check(env.model.entries(1) == 12, "tenant 1 holds %u entries, expected 12", env.model.entries(1));
}

// Tenant 1's commands wait for a held response stream; tenant 0's idle
// entries must still be removed
void response_hold_removals(FlowEnv& env) {
  IdleEntries idle(env, 40);

  env.response_ready_rate = 0;
  uint64_t accepted = env.commands_accepted;
  for (unsigned k = 0; k < 20; k++) env.command(OpInsert, 1, random_key(env.rng()), 0x3000 + k);
  env.run(200);
  env.checks.note("%llu of 20 INSERTs taken before sweeping starts",
                  static_cast<unsigned long long>(env.commands_accepted - accepted));

  // Two sweeps with every response held. The sweeper may wait 64 cycles per
  // removal for its queue, which the harness allows in every aging bound.
  // Events are counted at the port, because the model applies a removal only
  // after the held responses of every command that committed before it.
  aging_on(env, 4);
  uint64_t sweep = env.model.sweep_cycles();
  uint64_t bound = 2 * sweep + 1024 + 64 * idle.keys.size();
  uint64_t events = env.events_seen;
  uint64_t begun = env.cycle();
  run_until(env, [&] { return env.events_seen - events >= idle.keys.size(); }, bound);
  uint64_t out = env.events_seen - events;
  env.checks.note("%llu of %zu idle entries removed in %llu cycles with the response stream held",
                  static_cast<unsigned long long>(out), idle.keys.size(),
                  static_cast<unsigned long long>(env.cycle() - begun));
  env.checks.check(out == idle.keys.size(),
                   "%llu of %zu idle entries of AGE_LIMIT 1 removed in two sweeps (%llu cycles) while the response "
                   "stream was held",
                   static_cast<unsigned long long>(out), idle.keys.size(), static_cast<unsigned long long>(bound));

  // Release
  env.response_ready_rate = 1;
  run_until(env, [&] { return env.model.entries(0) == 0; }, 4 * sweep);
  env.drain();
  idle.check_reported();
  env.checks.check(env.model.entries(1) == 20, "tenant 1 holds %u entries, expected 20", env.model.entries(1));
}

// APB reset edge

struct ResetAccess {
  bool write;
  unsigned address;
  uint32_t data;
  // The access in the first cycle after the reset ends, or from inside the reset
  bool next_write;
  unsigned next_address;
  uint32_t next_data;
  bool next_in_reset;
};

void check_cleared(FlowEnv& env, const char* when) {
  const FlowPins& p = env.pins();
  env.checks.check(!p.pready && !p.pslverr && p.prdata == 0,
                   "%s: PREADY %d PSLVERR %d PRDATA 0x%08x, expected low, low and zero", when, p.pready, p.pslverr,
                   p.prdata);
}

// An access whose PREADY cycle sees rst_ni fall between the edges, from a
// requester that is not reset, then the requester's next access
void reset_access(FlowEnv& env, const ResetAccess& access) {
  const char* kind = access.write ? "write" : "read";
  ApbResult expected = access.write ? env.model.apb_write(access.address, access.data, 0xf)
                                    : env.model.apb_read(access.address);
  env.apb_drive(true, false, access.write, access.address, access.data);
  env.step();
  env.apb_drive(true, true, access.write, access.address, access.data);
  env.step();
  env.checks.check(!env.pins().pready, "%s of 0x%04x: PREADY in the first access cycle", kind, access.address);

  FlowPins before = env.step_reset_fall();
  FlowPins between = env.pins();
  env.checks.check(before.pready && before.pslverr == expected.error &&
                       (access.write || (before.prdata & expected.mask) == (expected.data & expected.mask)),
                   "%s of 0x%04x before the reset: PREADY %d PSLVERR %d PRDATA 0x%08x, expected 1, %d and 0x%08x",
                   kind, access.address, before.pready, before.pslverr, before.prdata, expected.error,
                   expected.data);
  env.checks.check(between.pready == before.pready && between.pslverr == before.pslverr &&
                       between.prdata == before.prdata,
                   "%s of 0x%04x: rst_ni fell between the edges and PREADY %d PSLVERR %d PRDATA 0x%08x became %d %d "
                   "0x%08x before the next rising edge",
                   kind, access.address, before.pready, before.pslverr, before.prdata, between.pready,
                   between.pslverr, between.prdata);

  // The access completed at that edge
  env.apb_drive(false, false, false, 0);
  unsigned hold = static_cast<unsigned>(env.range(2, 6));
  for (unsigned c = 0; c < hold; c++) {
    if (access.next_in_reset && c == hold - 2) {
      env.apb_drive(true, false, access.next_write, access.next_address, access.next_data);
    } else if (access.next_in_reset && c == hold - 1) {
      env.apb_drive(true, true, access.next_write, access.next_address, access.next_data);
    }
    env.step();
    check_cleared(env, c == 0 ? "at the first rising edge in reset" : "in reset");
  }
  env.end_reset();

  if (!access.next_in_reset) {
    env.apb_drive(true, false, access.next_write, access.next_address, access.next_data);
    env.step();
    env.apb_drive(true, true, access.next_write, access.next_address, access.next_data);
  }
  uint64_t cycles = 0;
  do {
    env.step();
    cycles++;
  } while (!env.pins().pready && cycles < env.params.depth + 4000);
  FlowPins done = env.pins();
  env.apb_drive(false, false, false, 0);
  env.checks.check(done.pready && env.ready(), "%s of 0x%04x after the reset: PREADY %d after %llu cycles, block ready %d",
                   access.next_write ? "write" : "read", access.next_address, done.pready,
                   static_cast<unsigned long long>(cycles), env.ready());
  ApbResult next = access.next_write ? env.model.apb_write(access.next_address, access.next_data, 0xf)
                                     : env.model.apb_read(access.next_address);
  env.checks.check(done.pslverr == next.error &&
                       (access.next_write || (done.prdata & next.mask) == (next.data & next.mask)),
                   "%s of 0x%04x after the reset: PSLVERR %d PRDATA 0x%08x, expected %d and 0x%08x",
                   access.next_write ? "write" : "read", access.next_address, done.pslverr, done.prdata, next.error,
                   next.data);
  env.step();
}

void apb_reset_edge(FlowEnv& env) {
  env.wait_ready();
  const std::vector<ResetAccess> accesses = {
      {false, reg::kSweepInterval, 0, false, reg::kSweepInterval, 0, false},
      {true, reg::kWeights, 0x2a17, true, reg::kWeights, 0x0203, false},
      {false, 0x0028, 0, false, reg::kId, 0, true},
  };
  for (const ResetAccess& access : accesses) {
    // A value that the reset clears
    env.write(reg::kSweepInterval, 0x1234);
    reset_access(env, access);
    env.read(reg::kSweepInterval);
    env.read(reg::kWeights);
  }
}

}  // namespace

std::vector<TestCase> with_turn_tests(std::vector<TestCase> tests) {
  tests.push_back({"cmd_weight_share", cmd_weight_share, 1000000});
  tests.push_back({"event_hold_commands", event_hold_commands, 1500000});
  tests.push_back({"response_hold_removals", response_hold_removals, 1500000});
  tests.push_back({"apb_reset_edge", apb_reset_edge, 100000});
  return tests;
}

}  // namespace swl::flow
