// Flow table harness tests
#include "flow_tests.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "flow_turn_tests.h"

namespace swl::flow {

namespace {

using TenantKey = std::pair<unsigned, Key>;

uint64_t new_action(FlowEnv& env) { return env.rng()() & kActionMask; }

void start(FlowEnv& env, unsigned tenants, bool random_matrices = true) {
  env.wait_ready();
  if (random_matrices) env.random_matrices();
  for (unsigned t = 0; t < tenants && t < env.params.tenants; t++) env.enable_tenant(t);
}

unsigned all_tenants(FlowEnv& env) { return env.params.tenants; }

// Inserts new random keys until count of them are held, with no lookups
std::vector<TenantKey> fill(FlowEnv& env, unsigned count, const std::function<unsigned()>& tenant) {
  std::vector<TenantKey> keys;
  unsigned sent = 0;
  env.wait_until(
      [&] {
        unsigned held = env.model.total_entries();
        if (held + env.commands_in_flight() < count && env.commands_waiting() < 16) {
          TenantKey key{tenant(), random_key(env.rng())};
          env.command(OpInsert, key.first, key.second, new_action(env));
          keys.push_back(key);
          sent++;
        }
        return held >= count || sent > 2 * count + 64;
      },
      200ull * count + 100000, "the table to fill");
  env.drain();
  return keys;
}

// Keys of every entry the model holds, by tenant
std::vector<std::vector<Key>> held_keys(FlowEnv& env) {
  std::vector<std::vector<Key>> keys(env.params.tenants);
  const FlowWays& ways = env.model.ways();
  for (unsigned w = 0; w < kWays; w++) {
    for (unsigned i = 0; i < ways.depth(); i++) {
      const Slot& slot = ways.at({w, i});
      if (slot.valid) keys[slot.tenant].push_back(slot.key);
    }
  }
  return keys;
}

void check_counts(FlowEnv& env) {
  // While the sweeper runs, a removal commits in the block, and leaves the
  // ENTRIES counts, before its event is handed over and the model applies
  // it (flow interface specification, Aging: a removal commits like a
  // command and sends one event; STATUS.CMD_IDLE is clear while it is under
  // way). The sweeper is therefore stopped for the counts, which are read
  // once no removal is under way and every event is in, and started again.
  const bool sweeping = env.model.sweep_enable();
  if (sweeping) {
    const double event_ready = env.event_ready_rate;
    env.event_ready_rate = 1.0;
    env.write(reg::kCtrl, 0);
    for (unsigned attempt = 0; attempt < 1000; attempt++) {
      const uint64_t events = env.events_seen;
      const bool idle = (env.read(reg::kStatus, false) & 2) != 0;
      env.run(64);
      if (idle && !env.pins().event_valid && env.events_seen == events) break;
    }
    env.drain();
    env.event_ready_rate = event_ready;
  }
  env.read(reg::kEntries);
  for (unsigned t = 0; t < env.params.tenants; t++) env.read(reg::tenant(t, reg::kTenantEntries));
  env.read(reg::kStatus);
  env.checks.check(env.model.consistent(), "model ways and dictionaries disagree");
  if (sweeping) env.write(reg::kCtrl, 1);
}

void aging_on(FlowEnv& env, unsigned interval) {
  env.write(reg::kSweepInterval, interval);
  env.write(reg::kCtrl, 1);
}

// Waits until the block has taken no command for 300 cycles, as it does once
// its queue is full behind a held response stream
void wait_intake_stop(FlowEnv& env) {
  uint64_t last = 0;
  uint64_t still = 0;
  env.wait_until(
      [&] {
        still = env.commands_accepted == last ? still + 1 : 0;
        last = env.commands_accepted;
        return still > 300;
      },
      20000, "the command intake to stop");
}

// Chains built from single-bit keys. With the other rows zero every key sits
// at index 0 of every way; keys 0 to 3 fill those slots and keys 5 to 8 make
// the path (0,0) -> (1,1) -> (2,2) -> (3,3) -> (0,4) -> (1,5) of the search.
// Key 8 is deleted again for a chain of four moves.
const std::vector<std::pair<unsigned, std::array<uint32_t, kWays>>> kChainRows = {
    {0, {0, 1, 0, 0}}, {5, {0, 1, 2, 0}}, {6, {0, 1, 2, 3}}, {7, {4, 1, 2, 3}}, {8, {4, 5, 4, 4}}};

std::vector<Key> chain_setup(FlowEnv& env, unsigned length) {
  for (unsigned t = 0; t < env.params.tenants; t++) {
    if (env.model.tenant(t).enable) env.enable_tenant(t, false);
  }
  for (const auto& [row, index] : kChainRows) {
    for (unsigned w = 0; w < kWays; w++) env.write(reg::matrix(w, row), index[w]);
  }
  env.enable_tenant(0);
  std::vector<unsigned> order = {0, 1, 2, 3};
  if (length >= 2) order.push_back(5);
  if (length >= 3) order.push_back(6);
  if (length >= 4) order.insert(order.end(), {8, 7});
  for (unsigned bit : order) env.command(OpInsert, 0, single_bit_key(bit), 0x100 + bit);
  if (length == 4) env.command(OpDelete, 0, single_bit_key(8));
  env.drain();
  std::vector<Key> moved = {single_bit_key(0), single_bit_key(5), single_bit_key(6), single_bit_key(7),
                            single_bit_key(8)};
  moved.resize(length);
  return moved;
}

void chain_teardown(FlowEnv& env) {
  for (unsigned bit : {0, 1, 2, 3, 4, 5, 6, 7, 8}) env.command(OpDelete, 0, single_bit_key(bit));
  env.drain();
  env.enable_tenant(0, false);
}

// Keeps lookups of the keys going, one a cycle
void keep_looking(FlowEnv& env, const std::vector<TenantKey>& keys, size_t* next) {
  env.tick = [&env, keys, next] {
    while (env.lookups_waiting() < 4 && !keys.empty()) {
      const TenantKey& key = keys[(*next)++ % keys.size()];
      env.lookup(key.first, key.second);
    }
  };
}

double lookup_rate(FlowEnv& env, uint64_t cycles) {
  uint64_t before = env.lookups_accepted;
  env.run(cycles);
  return double(env.lookups_accepted - before) / cycles;
}

// Commands

void cmd_status(FlowEnv& env) {
  start(env, 1, false);
  std::vector<Key> key;
  for (unsigned bit = 0; bit < 6; bit++) key.push_back(single_bit_key(bit));

  env.command(OpBad, 0, key[0]);
  env.command(OpInsert, 1, key[0], 1);
  env.command(OpInsert, 15, key[0], 1);
  env.command(OpUpdate, 0, key[0], 2);
  env.command(OpDelete, 0, key[0]);
  for (unsigned k = 0; k < 4; k++) env.command(OpInsert, 0, key[k], 0x10 + k);
  env.command(OpInsert, 0, key[2], 0x99);
  env.command(OpInsert, 0, key[4], 0x14);
  env.command(OpUpdate, 0, key[2], 0x22);
  env.command(OpDelete, 0, key[1]);
  env.command(OpBad, 3, key[3]);
  for (unsigned k = 0; k < 6; k++) {
    env.lookup(0, key[k]);
    env.lookup(1, key[k]);
  }
  env.drain();
  env.write(reg::tenant(0, reg::kEntryLimit), 3);
  env.command(OpInsert, 0, key[5], 0x15);
  env.command(OpDelete, 0, key[0]);
  env.command(OpInsert, 0, key[5], 0x15);
  for (unsigned k = 0; k < 6; k++) env.lookup(0, key[k]);
  env.drain();

  for (unsigned status = CmdOk; status <= CmdBadOpcode; status++) {
    env.checks.check(env.status_seen[status] > 0, "no response with status %s", cmd_status_name(status));
  }
  check_counts(env);
}

// INSERT, DELETE, INSERT, UPDATE, EXISTS and DELETE of a few keys at once,
// each looked up all the time, in two tenants that share the keys
void cmd_key_sequence(FlowEnv& env) {
  start(env, 2);
  env.result_ready_rate = 0.7;
  env.response_ready_rate = 0.5;
  env.command_rate = 0.6;
  for (unsigned round = 0; round < 40; round++) {
    std::vector<TenantKey> keys;
    for (unsigned k = 0; k < 4; k++) {
      Key key = random_key(env.rng());
      keys.push_back({0, key});
      keys.push_back({1, key});
    }
    size_t next = 0;
    keep_looking(env, keys, &next);
    for (unsigned opcode : {OpInsert, OpDelete, OpInsert, OpUpdate, OpInsert, OpDelete, OpUpdate, OpInsert}) {
      for (const TenantKey& key : keys) {
        if (env.uniform() < 0.8) env.command(opcode, key.first, key.second, new_action(env));
      }
      env.run(env.range(0, 12));
    }
    env.tick = nullptr;
    env.drain();
  }
  check_counts(env);
}

// An UPDATE or DELETE of a key queued while an INSERT moves it
void during_move(FlowEnv& env, unsigned opcode) {
  env.wait_ready();
  env.response_ready_rate = 0.8;
  for (unsigned delay = 0; delay < 24; delay++) {
    std::vector<Key> moved = chain_setup(env, 4);
    std::vector<TenantKey> watched = {{0, single_bit_key(4)}};
    for (const Key& key : moved) watched.push_back({0, key});
    size_t next = 0;
    keep_looking(env, watched, &next);
    env.run(8);
    env.command(OpInsert, 0, single_bit_key(4), 0x104);
    env.run(delay);
    const Key& target = moved[delay % moved.size()];
    env.command(opcode, 0, target, 0xabc0 + delay);
    env.command(opcode, 0, moved[(delay + 1) % moved.size()], 0xdef0 + delay);
    env.run(40);
    env.tick = nullptr;
    env.drain();
    chain_teardown(env);
  }
  check_counts(env);
}

void cmd_update_during_move(FlowEnv& env) { during_move(env, OpUpdate); }
void cmd_delete_during_move(FlowEnv& env) { during_move(env, OpDelete); }

// Chains of one to four moves, every moved key looked up all the time
void move_chains(FlowEnv& env) {
  env.wait_ready();
  std::vector<unsigned> seen(kMaxMoves + 1, 0);
  env.on_commit = [&](const CommandRecord& record, const Response& response, const Placement&) {
    if (record.command.opcode == OpInsert && response.status == CmdOk) seen[std::min(response.moves, kMaxMoves)]++;
  };
  for (unsigned round = 0; round < 3; round++) {
    for (unsigned length = 1; length <= kMaxMoves; length++) {
      std::vector<Key> moved = chain_setup(env, length);
      std::fill(seen.begin(), seen.end(), 0);
      std::vector<TenantKey> watched = {{0, single_bit_key(4)}};
      for (const Key& key : moved) watched.push_back({0, key});
      size_t next = round;
      keep_looking(env, watched, &next);
      env.run(6 + round);
      env.command(OpInsert, 0, single_bit_key(4), 0x104);
      env.run(60);
      env.tick = nullptr;
      env.drain();
      env.checks.check(seen[length] == 1, "chain of %u moves not made (moves seen %u %u %u %u %u %u)", length,
                       seen[0], seen[1], seen[2], seen[3], seen[4], seen[5]);
      chain_teardown(env);
    }
  }
  env.on_commit = nullptr;
}

// A node's ancestor entries beyond its own chain hold zero, which names slot
// (0,0). Here (0,0) is the only free candidate of a node at level 1 and then
// at level 2, so a search that counts a stale entry as on the chain misses it.
// Rows are given per key bit, and every key sits at index 0 where its row is
// zero.
struct ZeroSlotCase {
  std::vector<std::pair<unsigned, std::array<uint32_t, kWays>>> rows;
  std::vector<unsigned> fill;
  unsigned freed;
  unsigned moved;
  unsigned inserted;
  unsigned moves;
  unsigned way;
  unsigned index;
};

void move_zero_slot(FlowEnv& env) {
  start(env, 0, false);
  const std::vector<ZeroSlotCase> cases = {
      // Level 1: key 6 finds (0,2), (1,1), (2,2) and (3,2) taken, and key 1
      // in (1,1) moves to the freed (0,0)
      {{{1, {0, 1, 2, 2}}, {2, {2, 2, 2, 2}}, {3, {2, 2, 2, 2}}, {4, {2, 2, 2, 2}}, {5, {2, 2, 2, 2}},
        {6, {2, 1, 2, 2}}},
       {0, 1, 2, 3, 4, 5},
       0,
       1,
       6,
       1,
       1,
       1},
      // Level 2: key 19 finds index 2 of every way taken, key 18 in (2,2)
      // leads to key 11 in (1,3), and key 11 moves to the freed (0,0)
      {{{11, {0, 3, 3, 3}}, {12, {3, 3, 3, 3}}, {13, {3, 3, 3, 3}}, {14, {3, 3, 3, 3}}, {15, {2, 2, 2, 2}},
        {16, {2, 2, 2, 2}}, {17, {2, 2, 2, 2}}, {18, {2, 3, 2, 2}}, {19, {2, 2, 2, 2}}},
       {10, 11, 12, 13, 14, 15, 18, 16, 17},
       10,
       11,
       19,
       2,
       2,
       2},
  };

  Response seen;
  env.on_commit = [&](const CommandRecord& record, const Response& response, const Placement&) {
    if (record.command.opcode == OpInsert) seen = response;
  };
  for (const ZeroSlotCase& test : cases) {
    for (const auto& [row, index] : test.rows) {
      for (unsigned w = 0; w < kWays; w++) env.write(reg::matrix(w, row), index[w]);
    }
    env.enable_tenant(0);
    for (unsigned bit : test.fill) env.command(OpInsert, 0, single_bit_key(bit), 0x200 + bit);
    env.command(OpDelete, 0, single_bit_key(test.freed));
    env.drain();

    env.command(OpInsert, 0, single_bit_key(test.inserted), 0x200 + test.inserted);
    env.drain();
    env.checks.check(seen.status == CmdOk && seen.moves == test.moves && seen.way == test.way &&
                         seen.index == test.index,
                     "INSERT of key %u: status %u, %u moves, slot (%u,%u), expected OK, %u moves, slot (%u,%u)",
                     test.inserted, seen.status, seen.moves, seen.way, seen.index, test.moves, test.way,
                     test.index);
    env.lookup(0, single_bit_key(test.moved));
    env.lookup(0, single_bit_key(test.inserted));
    env.drain();

    for (unsigned bit : test.fill) env.command(OpDelete, 0, single_bit_key(bit));
    env.command(OpDelete, 0, single_bit_key(test.inserted));
    env.drain();
    env.enable_tenant(0, false);
  }
  env.on_commit = nullptr;
  check_counts(env);
}

// Near full with random matrices: each INSERT whose search the model
// predicts to move entries runs under lookups of every key on its chain
void move_chains_random(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned slots = kWays * env.params.depth;
  fill(env, slots * 90 / 100, [&] { return static_cast<unsigned>(env.rng()() % env.params.tenants); });
  std::vector<unsigned> seen(kMaxMoves + 1, 0);
  env.result_ready_rate = 0.8;
  for (unsigned attempt = 0; attempt < 4000 && seen[4] < 2; attempt++) {
    unsigned tenant = static_cast<unsigned>(env.rng()() % env.params.tenants);
    Key key = random_key(env.rng());
    Placement placement = env.model.ways().place(tenant, key);
    if (placement.status != CmdOk) break;
    if (placement.moves == 0) {
      env.command(OpInsert, tenant, key, new_action(env));
      continue;
    }
    env.drain();
    placement = env.model.ways().place(tenant, key);
    std::vector<TenantKey> watched = {{tenant, key}};
    for (const Move& move : placement.chain) {
      const Slot& slot = env.model.ways().at(move.from);
      watched.push_back({slot.tenant, slot.key});
    }
    size_t next = 0;
    keep_looking(env, watched, &next);
    env.run(4);
    env.command(OpInsert, tenant, key, new_action(env));
    env.wait_until([&] { return env.commands_in_flight() == 0; }, 4000, "the INSERT with moves");
    env.run(8);
    env.tick = nullptr;
    seen[placement.moves]++;
  }
  env.drain();
  env.checks.note("chains run under lookups: 1 move %u, 2 moves %u, 3 moves %u, 4 moves %u, 5 moves %u", seen[1],
                  seen[2], seen[3], seen[4], seen[5]);
  for (unsigned m = 1; m <= 3; m++) env.checks.check(seen[m] > 0, "no chain of %u moves reached", m);
  check_counts(env);
}

// Random commands and lookups of every tenant against the model
struct RandomTraffic {
  FlowEnv& env;
  std::vector<std::vector<Key>> pool;
  double command_share = 0.3;
  double disabled_share = 0.03;
  bool insert_only = false;

  explicit RandomTraffic(FlowEnv& e) : env(e), pool(e.params.tenants) {}

  const Key& pick(unsigned tenant) {
    static const Key none;
    if (pool[tenant].empty()) return none;
    return pool[tenant][env.rng()() % pool[tenant].size()];
  }

  void one_command() {
    unsigned tenant = static_cast<unsigned>(env.rng()() % env.params.tenants);
    double roll = env.uniform();
    if (roll < disabled_share) {
      env.command(OpInsert, static_cast<unsigned>(env.rng()() % 16), random_key(env.rng()), new_action(env));
    } else if (roll < 0.05) {
      env.command(OpBad, tenant, pick(tenant));
    } else if (roll < 0.5 || pool[tenant].empty() || insert_only) {
      Key key = random_key(env.rng());
      pool[tenant].push_back(key);
      env.command(OpInsert, tenant, key, new_action(env));
    } else if (roll < 0.55) {
      env.command(OpInsert, tenant, pick(tenant), new_action(env));
    } else if (roll < 0.75) {
      env.command(OpUpdate, tenant, env.uniform() < 0.9 ? pick(tenant) : random_key(env.rng()), new_action(env));
    } else {
      size_t index = env.rng()() % pool[tenant].size();
      env.command(OpDelete, tenant, env.uniform() < 0.9 ? pool[tenant][index] : random_key(env.rng()));
      if (env.uniform() < 0.9) {
        pool[tenant][index] = pool[tenant].back();
        pool[tenant].pop_back();
      }
    }
  }

  void one_lookup() {
    unsigned tenant = static_cast<unsigned>(env.rng()() % env.params.tenants);
    if (env.params.small && env.uniform() < 0.01) tenant = 4 + static_cast<unsigned>(env.rng()() % 12);
    bool present = tenant < env.params.tenants && !pool[tenant].empty() && env.uniform() < 0.8;
    env.lookup(tenant, present ? pick(tenant) : random_key(env.rng()));
  }

  void install() {
    env.tick = [this] {
      if (env.commands_waiting() < 4 && env.uniform() < command_share) one_command();
      if (env.lookups_waiting() < 4 && env.uniform() < 0.9) one_lookup();
    };
  }
};

void random_traffic(FlowEnv& env) {
  start(env, all_tenants(env) - 1);
  env.result_ready_rate = 0.6;
  env.response_ready_rate = 0.6;
  env.event_ready_rate = 0.6;
  env.credit_low_water = 2;
  env.credit_count_low = 1;
  env.credit_count_high = 3;
  RandomTraffic traffic(env);
  traffic.install();
  env.run(60000);
  env.tick = nullptr;
  env.drain();
  check_counts(env);
}

// Aging and inserts on a nearly full table, every commit checked exactly
void f5_random_aging_placement(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned slots = kWays * env.params.depth;
  fill(env, slots * 955 / 1000, [&] { return static_cast<unsigned>(env.rng()() % env.params.tenants); });
  for (unsigned t = 0; t < env.params.tenants; t++) env.write(reg::tenant(t, reg::kAgeLimit), 2 + t % 2);
  aging_on(env, 4);
  env.aging_slack = env.model.sweep_cycles();
  env.response_ready_rate = 0.7;
  env.event_ready_rate = 0.7;
  RandomTraffic traffic(env);
  traffic.pool = held_keys(env);
  traffic.command_share = 0.25;
  traffic.disabled_share = 0;
  env.write(reg::kWeights, 0x0303);
  traffic.install();
  uint64_t removals = 0;
  uint64_t moved_inserts = 0;
  env.on_event = [&](const Event&) { removals++; };
  // INSERTs only until the first FULL, then the whole mix
  traffic.insert_only = true;
  env.on_commit = [&](const CommandRecord&, const Response& response, const Placement&) {
    if (response.moves) moved_inserts++;
    if (response.status == CmdFull) traffic.insert_only = false;
  };
  env.run(4 * env.model.sweep_cycles());
  env.tick = nullptr;
  env.drain();
  env.checks.note("%llu removals, %llu INSERTs with moves, %u entries at the end",
                  static_cast<unsigned long long>(removals), static_cast<unsigned long long>(moved_inserts),
                  env.model.total_entries());
  env.checks.check(removals > 0 && moved_inserts > 0 && env.status_seen[CmdFull] > 0,
                   "no removal, no move or no FULL among the commits");
}

// Weights of zero count as one and a sweep interval under the floor of four
// runs at the floor, on a table full enough for moves to meet pending hits
void weights_zero_sweep_floor(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned slots = kWays * env.params.depth;
  fill(env, slots * 9 / 10, [&] { return static_cast<unsigned>(env.rng()() % env.params.tenants); });
  for (unsigned t = 0; t < env.params.tenants; t++) env.write(reg::tenant(t, reg::kAgeLimit), 2 + t % 2);
  env.write(reg::kWeights, 0);
  aging_on(env, 1);
  env.read(reg::kWeights);
  env.read(reg::kSweepInterval);
  env.aging_slack = env.model.sweep_cycles();

  RandomTraffic traffic(env);
  traffic.pool = held_keys(env);
  traffic.command_share = 0.5;
  traffic.disabled_share = 0;
  uint64_t removals = 0;
  env.on_event = [&](const Event&) { removals++; };
  uint64_t lookups_before = env.lookups_accepted;
  uint64_t commands_before = env.responses_seen;
  traffic.install();
  env.run(3 * env.model.sweep_cycles());
  env.tick = nullptr;
  env.drain();
  check_counts(env);

  uint64_t lookups = env.lookups_accepted - lookups_before;
  uint64_t commands = env.responses_seen - commands_before;
  env.checks.note("%llu lookups, %llu commands, %llu removals", static_cast<unsigned long long>(lookups),
                  static_cast<unsigned long long>(commands), static_cast<unsigned long long>(removals));
  env.checks.check(lookups > 0 && commands > 0 && removals > 0, "no lookup, no command or no removal went through");
}

// Hits that lose the age RAM write port to backlogged command churn wait in
// the mark buffer, where sweeper visits and moves can meet them
void aging_marks_race(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned slots = kWays * env.params.depth;
  std::vector<TenantKey> held = fill(env, slots * 9 / 10, [&] {
    return static_cast<unsigned>(env.rng()() % env.params.tenants);
  });
  for (unsigned t = 0; t < env.params.tenants; t++) env.write(reg::tenant(t, reg::kAgeLimit), 3);
  env.write(reg::kWeights, 0x0101);
  aging_on(env, 4);
  env.aging_slack = env.model.sweep_cycles();

  std::vector<TenantKey> hot(held.begin(), held.begin() + held.size() / 2);
  std::vector<TenantKey> churn(held.begin() + held.size() / 2, held.end());
  size_t next = 0;
  keep_looking(env, hot, &next);
  auto lookups = env.tick;
  size_t victim = 0;
  env.tick = [&] {
    lookups();
    while (env.commands_waiting() < 16) {
      TenantKey& old = churn[victim++ % churn.size()];
      env.command(OpDelete, old.first, old.second);
      old.second = random_key(env.rng());
      env.command(OpInsert, old.first, old.second, new_action(env));
    }
  };
  env.run(3 * env.model.sweep_cycles());
  env.tick = nullptr;
  env.drain();
  check_counts(env);
}

// Moves whose first copy leaves a slot of the way the sweeper is on, while
// its key is looked up in every other slot. A hit mark that meets a visit's
// write waits in the mark buffer, and the copy must then carry the mark.
// AGE_LIMIT 2 and three more sweeps hold the moved keys to the aging bounds.
void aging_moved_marked(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned slots = kWays * env.params.depth;
  fill(env, slots * 9 / 10, [&] { return static_cast<unsigned>(env.rng()() % env.params.tenants); });
  for (unsigned t = 0; t < env.params.tenants; t++) env.write(reg::tenant(t, reg::kAgeLimit), 2);
  env.write(reg::kWeights, 0x0101);
  aging_on(env, 4);
  uint64_t sweep_start = env.cycle();
  uint64_t way_cycles = env.model.sweep_cycles() / kWays;
  env.aging_slack = env.model.sweep_cycles();

  unsigned attempts = 0;
  while (env.cycle() < sweep_start + 2 * env.model.sweep_cycles()) {
    unsigned way = static_cast<unsigned>((env.cycle() - sweep_start) / way_cycles % kWays);
    unsigned tenant = static_cast<unsigned>(env.rng()() % env.params.tenants);
    Key key = random_key(env.rng());
    Placement placement = env.model.ways().place(tenant, key);
    if (placement.status != CmdOk || placement.moves == 0 || placement.chain[0].from.way != way) continue;
    const Slot& slot = env.model.ways().at(placement.chain[0].from);
    size_t next = 0;
    keep_looking(env, {{slot.tenant, slot.key}}, &next);
    env.run(4);
    env.command(OpInsert, tenant, key, new_action(env));
    env.wait_until([&] { return env.commands_in_flight() == 0; }, 4000, "the INSERT with moves");
    env.run(4);
    env.tick = nullptr;
    env.command(OpDelete, tenant, key);
    env.drain();
    attempts++;
  }
  env.checks.note("%u moves from the sweeper's way under lookups of the first moved key", attempts);
  env.run(3 * env.model.sweep_cycles());
  env.drain();
  check_counts(env);
}

// Tenants

void tenant_entry_limit(FlowEnv& env) {
  start(env, 2);
  env.write(reg::tenant(0, reg::kEntryLimit), 10);
  std::vector<Key> keys;
  for (unsigned k = 0; k < 14; k++) {
    keys.push_back(random_key(env.rng()));
    env.command(OpInsert, 0, keys.back(), k);
    env.command(OpInsert, 1, keys.back(), k);
  }
  env.drain();
  env.checks.check(env.model.entries(0) == 10 && env.model.entries(1) == 14, "tenant entries %u and %u",
                   env.model.entries(0), env.model.entries(1));
  env.command(OpDelete, 0, keys[0]);
  env.command(OpInsert, 0, keys[12], 12);
  env.command(OpInsert, 0, keys[13], 13);
  for (const Key& key : keys) env.lookup(0, key);
  env.drain();
  env.write(reg::tenant(0, reg::kEntryLimit), 0);
  env.command(OpInsert, 0, random_key(env.rng()), 1);
  env.command(OpUpdate, 0, keys[1], 7);
  env.drain();
  env.checks.check(env.status_seen[CmdQuota] == 6, "%llu QUOTA responses, expected 6",
                   static_cast<unsigned long long>(env.status_seen[CmdQuota]));
  check_counts(env);
  for (unsigned counter : {StatInserts, StatInsertFails}) env.read_counter(reg::stat(0, counter));
}

// One tenant gets no credits; the others keep their results flowing
void tenant_no_credits(FlowEnv& env) {
  unsigned starved = 1;
  env.credit_auto[starved] = false;
  start(env, all_tenants(env));
  std::vector<Key> keys;
  for (unsigned k = 0; k < 8; k++) {
    keys.push_back(random_key(env.rng()));
    for (unsigned t = 0; t < env.params.tenants; t++) env.command(OpInsert, t, keys.back(), t * 100 + k);
  }
  env.drain();

  for (unsigned k = 0; k < 12; k++) env.lookup(starved, keys[k % keys.size()]);
  env.run(50);
  std::vector<uint64_t> before = env.results_by_tenant;
  size_t next = 0;
  std::vector<TenantKey> others;
  for (unsigned t = 0; t < env.params.tenants; t++) {
    if (t != starved) others.push_back({t, keys[t % keys.size()]});
  }
  keep_looking(env, others, &next);
  double rate = lookup_rate(env, 20000);
  env.tick = nullptr;
  env.checks.note("lookup rate of the other tenants while tenant %u has no credits: %.3f", starved, rate);
  env.checks.check(env.results_by_tenant[starved] == 0, "tenant without credits got %llu results",
                   static_cast<unsigned long long>(env.results_by_tenant[starved]));
  for (unsigned t = 0; t < env.params.tenants; t++) {
    if (t != starved) {
      env.checks.check(env.results_by_tenant[t] > before[t] + 500, "tenant %u got %llu results", t,
                       static_cast<unsigned long long>(env.results_by_tenant[t] - before[t]));
    }
  }
  env.checks.check(rate > 0.9, "lookup rate %.3f of the other tenants", rate);
  uint64_t stall = env.read_counter(reg::stat(starved, StatCreditStall));
  env.checks.check(stall >= 20000, "credit stall count %llu of the tenant without credits",
                   static_cast<unsigned long long>(stall));
  env.read(reg::tenant(starved, reg::kCredits));

  env.give_credit(starved, 5);
  env.run(200);
  env.checks.check(env.results_by_tenant[starved] == 5, "tenant got %llu results for 5 credits",
                   static_cast<unsigned long long>(env.results_by_tenant[starved]));
  env.credit_auto[starved] = true;
  env.drain();
  check_counts(env);
}

// One tenant alone and without credits fills the result buffer to the edge
// of its quota, G plus the shared pool B - sum(G), and the next lookup waits
// in its ingress queue until a result leaves
void tenant_quota_edge(FlowEnv& env) {
  // Tenant 0 takes the credit transfer offered at reset
  unsigned alone = 1;
  unsigned guaranteed = 8;
  unsigned buffer = env.params.result_entries;
  unsigned pool = buffer - env.params.tenants * guaranteed;
  unsigned edge = guaranteed + pool;
  env.credit_auto[alone] = false;
  start(env, 0);
  env.enable_tenant(alone);
  env.checks.check(env.credits[alone] == 0, "tenant %u has %llu credits", alone,
                   static_cast<unsigned long long>(env.credits[alone]));
  for (unsigned t = 0; t < env.params.tenants; t++) {
    env.write(reg::tenant(t, reg::kQuota), guaranteed | buffer << 16);
  }
  std::vector<Key> keys;
  for (unsigned k = 0; k < 4; k++) {
    keys.push_back(random_key(env.rng()));
    env.command(OpInsert, alone, keys.back(), 0x500 + k);
  }
  env.drain();

  // Fill to the edge and one more
  uint64_t lookups_before = env.read_counter(reg::stat(alone, StatLookups));
  for (unsigned k = 0; k <= edge; k++) env.lookup(alone, k % 8 < 4 ? keys[k % 4] : random_key(env.rng()));
  env.run(4 * edge + 200);
  uint64_t admitted = env.read_counter(reg::stat(alone, StatLookups), false) - lookups_before;
  env.checks.check(env.results_by_tenant[alone] == 0, "tenant without credits got %llu results",
                   static_cast<unsigned long long>(env.results_by_tenant[alone]));
  env.checks.check(admitted == edge, "%llu lookups entered the pipeline, expected the quota edge %u",
                   static_cast<unsigned long long>(admitted), edge);
  env.checks.check(env.lookups_waiting() == 0, "%zu lookups not taken at the port", env.lookups_waiting());
  env.model.set_in_use(alone, edge);
  uint32_t shared = env.read(reg::kSharedInUse);
  env.checks.note("tenant %u alone holds %llu results, %u of them from the shared pool of %u", alone,
                  static_cast<unsigned long long>(admitted), shared, pool);

  // One result out lets exactly the waiting lookup in
  env.give_credit(alone, 1);
  env.run(200);
  admitted = env.read_counter(reg::stat(alone, StatLookups), false) - lookups_before;
  env.checks.check(env.results_by_tenant[alone] == 1, "tenant got %llu results for one credit",
                   static_cast<unsigned long long>(env.results_by_tenant[alone]));
  env.checks.check(admitted == edge + 1, "%llu lookups entered the pipeline after one result, expected %u",
                   static_cast<unsigned long long>(admitted), edge + 1);
  env.read(reg::kSharedInUse);

  env.credit_auto[alone] = true;
  env.drain();
  env.model.set_in_use(alone, 0);
  env.read(reg::kSharedInUse);
  check_counts(env);
}

void tenant_disabled(FlowEnv& env) {
  start(env, 2);
  unsigned off = 2;
  std::vector<Key> keys;
  for (unsigned k = 0; k < 16; k++) keys.push_back(random_key(env.rng()));
  for (const Key& key : keys) {
    env.command(OpInsert, 0, key, 1);
    env.command(OpInsert, off, key, 2);
    env.lookup(off, key);
    env.lookup(0, key);
  }
  env.drain();
  env.enable_tenant(off);
  for (const Key& key : keys) env.command(OpInsert, off, key, 3);
  env.drain();
  env.enable_tenant(off, false);
  for (const Key& key : keys) {
    env.lookup(off, key);
    env.lookup(0, key);
    env.command(OpUpdate, off, key, 4);
    env.command(OpDelete, off, key);
  }
  env.drain();
  env.checks.check(env.model.entries(off) == keys.size(), "disabled tenant lost its entries");
  env.checks.check(env.status_seen[CmdDisabled] == 3 * keys.size(), "%llu DISABLED responses",
                   static_cast<unsigned long long>(env.status_seen[CmdDisabled]));
  check_counts(env);
  env.read_counter(reg::stat(off, StatLookups));
}

// A matrix write is refused while an INSERT waits behind a stalled response
// stream, and accepted once the engine is idle
void f3_matrix_write_refused(FlowEnv& env) {
  start(env, 1);

  // How many commands the block takes with the response stream stalled
  env.response_ready_rate = 0;
  for (unsigned k = 0; k < 48; k++) env.command(OpDelete, 0, random_key(env.rng()));
  wait_intake_stop(env);
  uint64_t capacity = env.commands_accepted;
  env.response_ready_rate = 1;
  env.drain();
  env.checks.note("%llu commands taken with the response stream stalled", static_cast<unsigned long long>(capacity));

  // The INSERT is the last command taken, so it cannot have committed
  env.response_ready_rate = 0;
  uint64_t before = env.commands_accepted;
  for (uint64_t k = 0; k + 1 < capacity; k++) env.command(OpDelete, 0, random_key(env.rng()));
  Key stranded = random_key(env.rng());
  env.command(OpInsert, 0, stranded, 0x5a5a);
  env.wait_until([&] { return env.commands_accepted == before + capacity; }, 20000, "the INSERT to be queued");
  env.run(200);
  env.enable_tenant(0, false);
  uint32_t status = env.read(reg::kStatus, false);
  env.checks.check((status & 7) == 5, "STATUS 0x%x with an INSERT queued on an empty table, expected READY and EMPTY",
                   status);
  env.write(reg::matrix(0, 0), 0x155, 0xf, 1);
  env.write(reg::matrix(2, 100), 0x0aa, 0xf, 1);
  env.read(reg::matrix(0, 0));
  unsigned stranded_status = CmdOk;
  env.on_commit = [&](const CommandRecord& record, const Response& response, const Placement&) {
    if (record.command.opcode == OpInsert) stranded_status = response.status;
  };
  env.response_ready_rate = 1;
  env.drain();
  env.checks.check(stranded_status == CmdDisabled, "the stranded INSERT was answered %s",
                   cmd_status_name(stranded_status));

  // Accepted now. The write takes effect at the end of its first access
  // cycle, so a command offered in that cycle must wait a cycle
  uint64_t offered_accept = 0;
  env.on_commit = [&](const CommandRecord& record, const Response&, const Placement&) {
    offered_accept = record.accepted;
  };
  env.command(OpInsert, 0, stranded, 1);
  env.command_start = env.cycle() + 1;
  env.write(reg::matrix(0, 0), 0x155);
  uint64_t written = env.last_apb_cycle - 1;
  env.command_start = 0;
  env.drain();
  env.on_commit = nullptr;
  env.checks.check(offered_accept > written, "command taken in cycle %llu, the cycle of the accepted matrix write",
                   static_cast<unsigned long long>(offered_accept));

  // A fill with the new matrices
  env.random_matrices();
  env.enable_tenant(0);
  std::vector<Key> keys;
  for (unsigned k = 0; k < env.params.depth; k++) {
    keys.push_back(random_key(env.rng()));
    env.command(OpInsert, 0, keys.back(), k);
    if (k % 4 == 0) env.lookup(0, keys[env.rng()() % keys.size()]);
  }
  env.drain(400000);
  for (const Key& key : keys) env.lookup(0, key);
  env.drain();
  check_counts(env);
}

// Aging

void f1_hot_key_aging(FlowEnv& env) {
  start(env, 2);
  env.write(reg::tenant(0, reg::kAgeLimit), 2);
  Key hot = random_key(env.rng());
  env.command(OpInsert, 0, hot, 0x40);
  for (unsigned k = 0; k < 200; k++) env.command(OpInsert, k % 2, random_key(env.rng()), k);
  env.drain();
  bool hot_removed = false;
  env.on_event = [&](const Event& event) { hot_removed |= event.tenant == 0 && event.key == hot; };
  size_t next = 0;
  keep_looking(env, {{0, hot}}, &next);
  aging_on(env, 4);
  double rate = lookup_rate(env, 5 * env.model.sweep_cycles() / 2);
  env.wait_until([&] { return env.model.entries(0) == 1; }, 2 * env.model.sweep_cycles(), "tenant 0 to age out");
  env.tick = nullptr;
  env.drain();
  env.checks.note("lookups per cycle with one key hit every cycle and aging on: %.4f (target %.4f)", rate, 0.75);
  env.checks.check(rate >= 0.75, "lookup rate %.4f with SWEEP_INTERVAL 4", rate);
  env.checks.check(!hot_removed && env.model.value(0, hot), "the key hit every cycle was removed");
  env.checks.check(env.model.entries(1) == 100, "tenant 1 without an age limit lost entries");
  env.read_counter(reg::stat(0, StatAged));
}

// Idle entries of a disabled tenant keep being moved by another tenant's
// inserts and must still age out within the bounds
void f4_moved_idle_aging(FlowEnv& env) {
  start(env, 2);
  unsigned slots = kWays * env.params.depth;
  fill(env, slots * 85 / 100, [] { return 1u; });
  for (unsigned k = 0; k < slots / 20; k++) env.command(OpInsert, 0, random_key(env.rng()), k);
  env.drain();
  unsigned idle = env.model.entries(0);
  env.write(reg::tenant(0, reg::kAgeLimit), 2);
  env.enable_tenant(0, false);
  uint64_t idle_moves = 0;
  env.on_commit = [&](const CommandRecord&, const Response&, const Placement& placement) {
    for (const Move& move : placement.chain) idle_moves += env.model.ways().at(move.to).tenant == 0;
  };
  std::vector<Key> churn = held_keys(env)[1];
  env.tick = [&] {
    if (env.commands_waiting() < 4) {
      size_t index = env.rng()() % churn.size();
      env.command(OpDelete, 1, churn[index]);
      churn[index] = random_key(env.rng());
      env.command(OpInsert, 1, churn[index], 1);
    }
  };
  aging_on(env, 4);
  env.wait_until([&] { return env.model.entries(0) == 0; }, 8 * env.model.sweep_cycles(), "the idle tenant to empty");
  env.tick = nullptr;
  env.drain();
  env.checks.note("%u idle entries removed, %llu moves of idle entries", idle,
                  static_cast<unsigned long long>(idle_moves));
  env.checks.check(idle_moves > 0, "no idle entry was moved");
  env.read_counter(reg::stat(0, StatAged));
}

// Removals wait while the event stream is full; each is reported once
void aging_event_stall(FlowEnv& env) {
  start(env, 2);
  env.write(reg::tenant(0, reg::kAgeLimit), 1);
  std::vector<Key> keys;
  for (unsigned k = 0; k < 300; k++) {
    keys.push_back(random_key(env.rng()));
    env.command(OpInsert, 0, keys.back(), k);
  }
  Key marker = random_key(env.rng());
  env.command(OpInsert, 1, marker, 0);
  env.drain();
  uint64_t events = 0;
  env.on_event = [&](const Event&) { events++; };
  env.event_ready_rate = 0;
  uint64_t count = 0;
  bool looking = true;
  env.tick = [&] {
    if (++count % 256 == 0) env.command(OpUpdate, 1, marker, count);
    if (looking && count % 16 == 0 && env.lookups_waiting() < 2) env.lookup(0, keys[env.rng()() % keys.size()]);
  };
  aging_on(env, 4);
  env.run(3 * env.model.sweep_cycles() / 2);
  env.checks.check(events == 0, "%llu events while the stream was held", static_cast<unsigned long long>(events));
  env.event_ready_rate = 0.5;
  looking = false;
  env.wait_until([&] { return env.model.entries(0) == 0; }, 6 * env.model.sweep_cycles(), "tenant 0 to empty");
  env.tick = nullptr;
  env.drain();
  env.run(env.model.sweep_cycles());
  env.checks.check(events == keys.size(), "%llu events for %zu entries", static_cast<unsigned long long>(events),
                   keys.size());
  env.read_counter(reg::stat(0, StatAged));
}

// Every tenant with its own limit; kept keys hit within limit - 1 sweeps
void aging_bounds(FlowEnv& env) {
  start(env, all_tenants(env));
  std::vector<TenantKey> kept;
  std::vector<unsigned> held(env.params.tenants, 0);
  for (unsigned t = 0; t < env.params.tenants; t++) {
    unsigned limit = t % 4;
    env.write(reg::tenant(t, reg::kAgeLimit), limit);
    for (unsigned k = 0; k < 24; k++) {
      Key key = random_key(env.rng());
      env.command(OpInsert, t, key, k);
      if (limit >= 2 && k < 6) kept.push_back({t, key});
    }
  }
  env.drain();
  aging_on(env, 4);
  uint64_t sweep = env.model.sweep_cycles();
  uint64_t period = sweep / 2;
  uint64_t count = 0;
  env.tick = [&] {
    if (++count % period == 0) {
      for (const TenantKey& key : kept) env.lookup(key.first, key.second);
    }
  };
  env.run(6 * sweep);
  env.tick = nullptr;
  env.drain();
  for (unsigned t = 0; t < env.params.tenants; t++) {
    unsigned limit = t % 4;
    unsigned expected = limit == 0 ? 24 : limit >= 2 ? 6 : 0;
    env.checks.check(env.model.entries(t) == expected, "tenant %u with AGE_LIMIT %u holds %u entries, expected %u", t,
                     limit, env.model.entries(t), expected);
  }
  for (const TenantKey& key : kept) {
    env.checks.check(env.model.value(key.first, key.second).has_value(), "a key of tenant %u hit every half sweep was removed",
                     key.first);
  }
}

// Commit protocol races

// Commands queued behind a stalled response stream, up to the most the
// block takes; returns that number
uint64_t stall_capacity(FlowEnv& env, unsigned tenant) {
  env.response_ready_rate = 0;
  uint64_t start_count = env.commands_accepted;
  for (unsigned k = 0; k < 48; k++) env.command(OpDelete, tenant, random_key(env.rng()));
  wait_intake_stop(env);
  uint64_t taken = env.commands_accepted - start_count;
  env.response_ready_rate = 1;
  env.drain();
  return taken;
}

// A removal commits while an INSERT of the same key waits, its pass made,
// behind a stalled response stream
void commit_removal_race(FlowEnv& env) {
  start(env, 2);
  uint64_t capacity = stall_capacity(env, 1);
  env.write(reg::tenant(0, reg::kAgeLimit), 1);
  for (unsigned round = 0; round < 3; round++) {
    Key key = random_key(env.rng());
    env.command(OpInsert, 0, key, 0x100 + round);
    env.drain();
    if (round == 0) aging_on(env, 4);

    env.response_ready_rate = 0;
    for (uint64_t k = 0; k + 1 < capacity; k++) env.command(OpDelete, 1, random_key(env.rng()));
    env.command(OpInsert, 0, key, 0x200 + round);
    uint64_t removed_seq = UINT64_MAX;
    uint64_t insert_seq = 0;
    unsigned insert_status = CmdOk;
    env.on_event = [&](const Event& event) {
      if (event.key == key) removed_seq = event.seq;
    };
    env.on_commit = [&](const CommandRecord& record, const Response& response, const Placement&) {
      if (record.command.opcode == OpInsert && record.command.key == key) {
        insert_seq = response.seq;
        insert_status = response.status;
      }
    };
    bool evented = false;
    uint64_t events_before = env.events_seen;
    env.wait_until(
        [&] {
          evented = env.events_seen > events_before;
          return evented || env.cycle() > env.aging_epoch + 16 * env.model.sweep_cycles();
        },
        4 * env.model.sweep_cycles(), "the removal");
    env.response_ready_rate = 1;
    env.drain();
    env.lookup(0, key);
    env.drain();
    env.checks.check(removed_seq < insert_seq && insert_status == CmdOk,
                     "round %u: removal seq %lld and INSERT seq %llu %s, expected the removal first and OK", round,
                     removed_seq == UINT64_MAX ? -1ll : static_cast<long long>(removed_seq),
                     static_cast<unsigned long long>(insert_seq), cmd_status_name(insert_status));
    env.on_event = nullptr;
    env.on_commit = nullptr;
    env.command(OpDelete, 0, key);
    env.drain();
  }
}

// Slot pairs for races at a sweeper visit: keys 16 + 2j and 17 + 2j share
// slot (0, 32 + 60j) in every way
struct VisitRace {
  unsigned index;
  Key first;
  Key second;
};

std::vector<VisitRace> visit_races(FlowEnv& env) {
  std::vector<VisitRace> races;
  for (unsigned j = 0; j < 16; j++) {
    VisitRace race{32 + 60 * j, single_bit_key(16 + 2 * j), single_bit_key(17 + 2 * j)};
    for (unsigned w = 0; w < kWays; w++) {
      env.write(reg::matrix(w, 16 + 2 * j), race.index);
      env.write(reg::matrix(w, 17 + 2 * j), race.index);
    }
    races.push_back(race);
  }
  return races;
}

// Runs one round: the first key of each pair is inserted while the sweeper
// is past way 0, so with AGE_LIMIT L the L-th visit of its slot after that
// asks for its removal. At an offset of -40 + 5j cycles from that visit the
// commands given by issue go out.
void visit_round(FlowEnv& env, const std::vector<VisitRace>& races, unsigned limit, int shift,
                 const std::function<void(const VisitRace&)>& issue) {
  uint64_t sweep = env.model.sweep_cycles();
  unsigned interval = env.model.sweep_interval();
  uint64_t way_pass = uint64_t(env.params.depth) * interval;
  env.wait_until(
      [&] {
        uint64_t phase = (env.cycle() - env.aging_epoch) % sweep;
        return phase > way_pass + 200 && phase < sweep - 2000;
      },
      2 * sweep, "the sweeper to leave way 0");
  uint64_t sweep_start = env.cycle() - (env.cycle() - env.aging_epoch) % sweep + sweep * limit;
  for (const VisitRace& race : races) env.command(OpInsert, 0, race.first, race.index);
  env.drain_commands();
  std::vector<uint64_t> when;
  for (unsigned j = 0; j < races.size(); j++) {
    when.push_back(sweep_start + uint64_t(races[j].index) * interval - 40 + 5 * j + shift);
  }
  size_t next = 0;
  auto lookups = env.tick;
  env.tick = [&] {
    if (lookups) lookups();
    while (next < when.size() && env.cycle() >= when[next]) issue(races[next++]);
  };
  env.wait_until([&] { return next == when.size(); }, (limit + 2) * sweep, "the races");
  env.run(2000);
  env.tick = lookups;
  env.drain_commands();
}

// DELETE of an entry at its age limit and an INSERT of another key into the
// same slot, around the visit that asks for the removal
void commit_slot_reuse(FlowEnv& env) {
  env.wait_ready();
  std::vector<VisitRace> races = visit_races(env);
  env.write(reg::tenant(0, reg::kAgeLimit), 2);
  env.enable_tenant(0);
  aging_on(env, 4);
  bool second_removed = false;
  for (int shift : {0, 2}) {
    std::set<Key> seconds;
    for (const VisitRace& race : races) seconds.insert(race.second);
    env.on_event = [&](const Event& event) { second_removed |= seconds.count(event.key) > 0; };
    visit_round(env, races, 2, shift, [&](const VisitRace& race) {
      env.command(OpDelete, 0, race.first);
      env.command(OpInsert, 0, race.second, 0x77);
    });
    env.on_event = nullptr;
    for (const VisitRace& race : races) {
      env.checks.check(env.model.value(0, race.second).has_value(), "key %s gone right after its INSERT",
                       key_text(race.second).c_str());
      env.command(OpDelete, 0, race.second);
    }
    env.drain();
  }
  env.checks.check(!second_removed, "an entry was removed by the removal of its slot's former occupant");
  env.checks.note("%llu DELETEs answered OK, %llu NOT_FOUND",
                  static_cast<unsigned long long>(env.model.stat(0, StatDeletes)),
                  static_cast<unsigned long long>(env.status_seen[CmdNotFound]));
}

// An INSERT of a key whose removal is under way, while admission holds
// command slots back behind backlogged lookups
void commit_after_removal(FlowEnv& env) {
  env.wait_ready();
  std::vector<VisitRace> races = visit_races(env);
  env.write(reg::tenant(0, reg::kAgeLimit), 1);
  env.write(reg::kWeights, 0x01ff);
  env.enable_tenant(0);
  env.enable_tenant(1);
  std::vector<TenantKey> busy;
  for (unsigned k = 0; k < 64; k++) busy.push_back({1, random_key(env.rng())});
  for (const TenantKey& key : busy) env.command(OpInsert, 1, key.second, 1);
  env.drain();
  size_t next = 0;
  keep_looking(env, busy, &next);
  aging_on(env, 4);
  for (int shift : {0, 2, 4}) {
    visit_round(env, races, 1, shift, [&](const VisitRace& race) { env.command(OpInsert, 0, race.first, 0x55); });
    for (const VisitRace& race : races) env.command(OpDelete, 0, race.first);
    env.drain_commands();
  }
  env.tick = nullptr;
  env.drain();
  env.checks.note("%llu EXISTS and %llu events over %zu races", static_cast<unsigned long long>(env.status_seen[CmdExists]),
                  static_cast<unsigned long long>(env.events_seen), 3 * races.size());
}

// Aging removals and INSERTs with moves on a nearly full table, with INSERTs
// of keys whose removal is under way: passes go stale and the write log
// window is passed
void commit_stale_pass(FlowEnv& env) {
  start(env, 2);
  unsigned slots = kWays * env.params.depth;
  fill(env, slots * 80 / 100, [] { return 1u; });
  std::vector<Key> idle;
  for (unsigned k = 0; k < slots / 10; k++) {
    idle.push_back(random_key(env.rng()));
    env.command(OpInsert, 0, idle.back(), k);
  }
  env.drain();
  env.write(reg::tenant(0, reg::kAgeLimit), 1);
  aging_on(env, 4);
  env.aging_slack = env.model.sweep_cycles();
  env.response_ready_rate = 0.8;
  uint64_t moved = 0;
  env.on_commit = [&](const CommandRecord&, const Response& response, const Placement&) { moved += response.moves > 0; };
  env.tick = [&] {
    if (env.commands_waiting() < 2) {
      env.command(OpInsert, 1, random_key(env.rng()), 1);
      env.command(OpInsert, 0, idle[env.rng()() % idle.size()], 2);
    }
  };
  env.run(2 * env.model.sweep_cycles());
  env.tick = nullptr;
  env.drain();
  env.checks.note("%llu INSERTs with moves, %llu removals, %llu EXISTS", static_cast<unsigned long long>(moved),
                  static_cast<unsigned long long>(env.events_seen),
                  static_cast<unsigned long long>(env.status_seen[CmdExists]));
  env.checks.check(moved > 0 && env.events_seen > 0, "no moves or no removals");
}

// A search that ends early while passes of later nodes are still in the
// pipeline, followed at once by more INSERTs that search
void commit_search_tail(FlowEnv& env) {
  env.wait_ready();
  for (unsigned length = 1; length <= kMaxMoves; length++) {
    chain_setup(env, length);
    env.command(OpInsert, 0, single_bit_key(4), 4);
    env.command(OpInsert, 0, single_bit_key(9), 9);
    env.command(OpInsert, 0, single_bit_key(10), 10);
    env.command(OpUpdate, 0, single_bit_key(0), 0xaa);
    for (unsigned bit : {0, 4, 5, 6, 7, 8, 9, 10}) env.lookup(0, single_bit_key(bit));
    env.drain();
    for (unsigned bit : {9, 10}) env.command(OpDelete, 0, single_bit_key(bit));
    chain_teardown(env);
  }
  check_counts(env);
}

// Registers

void reg_reset_values(FlowEnv& env) {
  env.wait_ready();
  for (unsigned address : {reg::kId, reg::kCtrl, reg::kStatus, reg::kErrStatus, reg::kIrqMask, reg::kErrTenant,
                           reg::kSweepInterval, reg::kWeights, reg::kSharedInUse, reg::kEntries}) {
    env.read(address);
  }
  for (unsigned t = 0; t < 16; t++) {
    for (unsigned offset = 0; offset < reg::kTenantStride; offset += 4) env.read(reg::tenant(t, offset));
    // HI words before any LO read show the holding registers' reset value
    for (unsigned counter = 0; counter < TenantStats; counter++) env.read(reg::stat(t, counter) + 4);
    for (unsigned counter = 0; counter < TenantStats; counter++) env.read_counter(reg::stat(t, counter));
  }
  for (unsigned counter = 0; counter < GlobalStats; counter++) env.read(reg::global_stat(counter) + 4);
  for (unsigned counter = 0; counter < GlobalStats; counter++) env.read_counter(reg::global_stat(counter));
  for (unsigned w = 0; w < kWays; w++) {
    for (unsigned row : {0u, 1u, 319u, 320u, 323u, 324u, 511u}) env.read(reg::matrix(w, row));
  }
  for (unsigned address : {0x0006u, 0x0028u, 0x003Cu, 0x0088u, 0x00C4u, 0x0200u, 0x0418u, 0x1510u, 0x1ffcu, 0x3000u, 0x7ffcu,
                           0x8002u, 0x8044u, 0xfffcu}) {
    env.read(address);
  }
  env.checks.check(!env.pins().irq, "irq high after reset");
}

void reg_access(FlowEnv& env) {
  env.wait_ready();

  // Read-write fields, reserved bits
  for (unsigned address : {reg::kCtrl, reg::kIrqMask, reg::kSweepInterval, reg::kWeights}) {
    for (uint32_t value : {0xffffffffu, 0u, 0x5a5a5a5au, 0xa5a5a5a5u}) {
      env.write(address, value);
      env.read(address);
    }
  }
  for (unsigned t = 0; t < env.params.tenants; t++) {
    for (unsigned offset : {reg::kTenantCtrl, reg::kEntryLimit, reg::kAgeLimit}) {
      env.write(reg::tenant(t, offset), static_cast<uint32_t>(env.rng()()));
      env.read(reg::tenant(t, offset));
      env.write(reg::tenant(t, offset), offset == reg::kEntryLimit ? kWays * env.params.depth : 0);
    }
  }
  for (unsigned w = 0; w < kWays; w++) {
    for (unsigned row = 0; row < kHashRows; row += 37) {
      env.write(reg::matrix(w, row), 0xffffffff);
      env.read(reg::matrix(w, row));
      env.write(reg::matrix(w, row), 0);
    }
  }

  // Refusals: read-only, unlisted, strobes, quotas, matrices
  for (unsigned address : {reg::kId, reg::kStatus, reg::kErrTenant, reg::kSharedInUse, reg::kEntries,
                           reg::global_stat(0), reg::tenant(0, reg::kTenantEntries), reg::tenant(1, reg::kCredits),
                           reg::stat(0, StatLookups), reg::stat(0, StatLookups) + 4, 0x0028u, 0x0418u, 0x7000u, 0x0005u}) {
    env.write(address, 0xffffffff);
  }
  env.write(reg::tenant(0, reg::kTenantCtrl), 1, 0x7);
  env.write(reg::kWeights, 0x0303, 0x1);
  env.read(reg::kWeights);
  unsigned buffer = env.params.result_entries;
  env.write(reg::tenant(0, reg::kQuota), buffer | (buffer << 16));
  env.write(reg::tenant(0, reg::kQuota), 0 | (7u << 16));
  env.write(reg::tenant(1, reg::kQuota), (buffer - buffer / env.params.tenants * (env.params.tenants - 2)) | (3u << 16));
  env.write(reg::tenant(1, reg::kQuota), (buffer - buffer / env.params.tenants * (env.params.tenants - 2) + 1));
  env.read(reg::tenant(1, reg::kQuota));
  env.enable_tenant(3);
  env.write(reg::matrix(1, 1), 5);
  env.read(reg::matrix(1, 1));
  env.enable_tenant(3, false);

  // Error causes, mask and clear
  env.write(reg::kIrqMask, 7);
  env.credit_auto[0] = false;
  for (unsigned k = 0; k < 258; k++) env.give_credit(0, 255);
  env.wait_until([&] { return env.model.err_status() & reg::kErrCreditOverflow; }, 2000, "the credit overflow");
  env.run(4);
  env.read(reg::tenant(0, reg::kCredits));
  env.read(reg::kErrStatus);
  env.read(reg::kErrTenant);
  env.checks.check(env.pins().irq, "irq low with CREDIT_OVERFLOW set and unmasked");
  env.write(reg::kErrStatus, reg::kErrCreditOverflow);
  env.read(reg::kErrStatus);
  env.checks.check(!env.pins().irq, "irq high after the clear");

  env.enable_tenant(2);
  for (unsigned bit = 0; bit < 5; bit++) env.command(OpInsert, 2, single_bit_key(bit), bit);
  env.drain();
  if (env.params.small) {
    env.lookup(9, random_key(env.rng()));
    env.drain();
  }
  env.write(reg::kIrqMask, 2);
  env.read(reg::kErrStatus);
  env.read(reg::kErrTenant);
  env.checks.check(env.pins().irq == env.model.irq(), "irq %d with ERR_STATUS 0x%x and mask 2", env.pins().irq,
                   env.model.err_status());
  env.write(reg::kErrStatus, 0);
  env.read(reg::kErrStatus);
  env.write(reg::kErrStatus, 7);
  env.read(reg::kErrStatus);
  env.checks.check(!env.pins().irq, "irq high with ERR_STATUS clear");
}

// Error causes against their clear, and two causes in one cycle
void reg_error_timing(FlowEnv& env) {
  env.credit_auto.assign(env.params.tenants, false);
  env.wait_ready();
  env.run(10);
  uint64_t missing = 0xffff - env.credits[0];
  for (; missing > 255; missing -= 255) env.give_credit(0, 255);
  env.give_credit(0, static_cast<unsigned>(missing));
  env.wait_until([&] { return env.credits[0] == 0xffff; }, 2000, "the credit counter to reach 65,535");
  env.run(4);
  env.checks.check(env.read(reg::kErrStatus) == 0, "CREDIT_OVERFLOW set at exactly 65,535");

  // A cause in the first access cycle of its clear stays set
  env.give_credit(0, 1);
  env.run(20);
  env.read(reg::kErrStatus);
  env.give_credit(0, 1);
  env.credit_start = env.cycle() + 1;
  env.write(reg::kErrStatus, reg::kErrCreditOverflow);
  env.credit_start = 0;
  env.model.count_credit_overflow(0);
  env.run(4);
  uint32_t status = env.read(reg::kErrStatus, false);
  env.checks.check(status & reg::kErrCreditOverflow, "CREDIT_OVERFLOW arriving in the cycle of its clear was lost");
  env.write(reg::kErrStatus, reg::kErrCreditOverflow);
  env.read(reg::kErrStatus);

  // Two causes in one cycle record the tenant of the lower bit
  if (env.params.small) {
    for (unsigned k = 0; k < 258; k++) env.give_credit(2, 255);
    env.wait_until([&] { return env.credits[2] == 0xffff; }, 2000, "the credit counter to fill");
    env.run(30);
    env.write(reg::kErrStatus, 7);
    uint64_t when = env.cycle() + 10;
    env.lookup_start = when;
    env.credit_start = when;
    env.lookup(9, random_key(env.rng()));
    env.give_credit(2, 255);
    env.run(30);
    env.lookup_start = 0;
    env.credit_start = 0;
    env.drain();
    env.read(reg::kErrStatus);
    uint32_t tenant = env.read(reg::kErrTenant, false);
    env.checks.check(tenant == 2, "ERR_TENANT %u after BAD_TENANT of tenant 9 and CREDIT_OVERFLOW of tenant 2 in one "
                     "cycle, expected 2", tenant);
  }
  env.credit_auto.assign(env.params.tenants, true);
  env.drain();
}

void reg_counters(FlowEnv& env) {
  env.wait_ready();
  for (unsigned length = 1; length <= kMaxMoves; length++) {
    chain_setup(env, length);
    env.command(OpInsert, 0, single_bit_key(4), 4);
    env.drain();
    chain_teardown(env);
  }
  chain_setup(env, 1);
  env.command(OpInsert, 0, single_bit_key(4), 4);
  env.command(OpInsert, 0, single_bit_key(9), 9);
  env.drain();
  chain_teardown(env);
  env.random_matrices();
  start(env, all_tenants(env), false);

  // Commands and lookups take turns, so every counter moves while no lookup
  // overlaps a command
  RandomTraffic traffic(env);
  for (unsigned phase = 0; phase < 8; phase++) {
    traffic.command_share = phase % 2 ? 0.0 : 0.5;
    env.tick = [&] {
      if (phase % 2 == 0 && env.commands_waiting() < 4 && env.uniform() < traffic.command_share) traffic.one_command();
      if (phase % 2 == 1 && env.lookups_waiting() < 4) traffic.one_lookup();
    };
    env.run(2500);
    env.tick = nullptr;
    env.drain();
  }

  for (unsigned t = 0; t < env.params.tenants; t++) {
    for (unsigned counter = 0; counter < TenantStats; counter++) env.read_counter(reg::stat(t, counter));
  }
  for (unsigned counter = 0; counter < GlobalStats; counter++) {
    if (counter != StatPasses) env.read_counter(reg::global_stat(counter));
  }
  uint64_t passes = env.read_counter(reg::global_stat(StatPasses), false);
  uint64_t least = env.model.global_stat(StatPasses);
  env.checks.note("PASSES %llu, at least %llu by the model", static_cast<unsigned long long>(passes),
                  static_cast<unsigned long long>(least));
  env.checks.check(passes >= least, "PASSES %llu below the %llu passes the commits need",
                   static_cast<unsigned long long>(passes), static_cast<unsigned long long>(least));

  // The HI read returns what the LO read held
  env.read(reg::stat(1, StatLookups));
  for (unsigned k = 0; k < 50; k++) env.lookup(1, random_key(env.rng()));
  env.drain();
  env.read(reg::stat(1, StatLookups) + 4);

  env.write(reg::stat(0, reg::kStatClear / 8), 1);
  env.write(reg::kGlobalStatClear, 1);
  for (unsigned counter = 0; counter < TenantStats; counter++) env.read_counter(reg::stat(0, counter));
  for (unsigned counter = 0; counter < GlobalStats; counter++) env.read_counter(reg::global_stat(counter));
  env.read_counter(reg::stat(1, StatLookups));
}

// Reset

void reset_mid_traffic(FlowEnv& env) {
  for (unsigned round = 0; round < 3; round++) {
    start(env, all_tenants(env));
    env.write(reg::tenant(0, reg::kAgeLimit), 1);
    aging_on(env, 4);
    env.result_ready_rate = 0.7;
    env.response_ready_rate = 0.7;
    RandomTraffic traffic(env);
    traffic.install();
    env.run(env.range(3000, 12000));
    env.tick = nullptr;
    env.reset(static_cast<unsigned>(env.range(1, 6)));
    env.wait_ready();
    for (unsigned address : {reg::kCtrl, reg::kStatus, reg::kEntries, reg::tenant(0, reg::kTenantCtrl),
                             reg::matrix(0, 0), reg::stat(0, StatLookups)}) {
      env.read(address);
    }
    env.enable_tenant(0);
    for (const Key& key : traffic.pool[0]) env.lookup(0, key);
    env.drain();
  }
}

void first_cycle_access(FlowEnv& env) {
  for (unsigned round = 0; round < 2; round++) {
    std::vector<Key> keys;
    for (unsigned k = 0; k < 8; k++) {
      keys.push_back(random_key(env.rng()));
      env.lookup(0, keys.back());
      env.command(OpInsert, 0, keys.back(), k);
    }
    env.read(reg::kId);
    env.checks.check(env.ready(), "register access completed before initialization");
    env.drain();
    env.enable_tenant(0);
    for (const Key& key : keys) {
      env.command(OpInsert, 0, key, 7);
      env.lookup(0, key);
    }
    env.drain();
    check_counts(env);
    RandomTraffic traffic(env);
    traffic.install();
    env.run(env.range(500, 3000));
    env.tick = nullptr;
    env.reset(1);
  }
  env.wait_ready();
}

// Targets

void fill_to_full(FlowEnv& env, bool every_tenant) {
  start(env, every_tenant ? all_tenants(env) : 1);
  unsigned slots = kWays * env.params.depth;
  double fill_at_full = 0;
  bool full = false;
  env.on_commit = [&](const CommandRecord&, const Response& response, const Placement&) {
    if (response.status == CmdFull && !full) {
      full = true;
      fill_at_full = double(env.model.total_entries()) / slots;
    }
  };
  env.tick = [&] {
    if (!full && env.commands_waiting() < 16) {
      unsigned tenant = every_tenant ? static_cast<unsigned>(env.rng()() % env.params.tenants) : 0;
      env.command(OpInsert, tenant, random_key(env.rng()), new_action(env));
    }
  };
  env.wait_until([&] { return full; }, 400ull * slots, "the first FULL");
  env.tick = nullptr;
  env.drain();
  env.checks.note("fill before the first FULL (%s): %.2f%% of %u slots (target 95%%)",
                  every_tenant ? "all tenants" : "one tenant", 100 * fill_at_full, slots);
  env.checks.check(fill_at_full >= 0.95, "fill %.2f%% before the first FULL", 100 * fill_at_full);
  check_counts(env);
}

void f2_fill_one_tenant(FlowEnv& env) { fill_to_full(env, false); }
void f2_fill_all_tenants(FlowEnv& env) { fill_to_full(env, true); }

void perf_lookup_rate(FlowEnv& env) {
  start(env, all_tenants(env));
  std::vector<TenantKey> keys;
  for (unsigned k = 0; k < 256; k++) {
    keys.push_back({k % env.params.tenants, random_key(env.rng())});
    env.command(OpInsert, keys.back().first, keys.back().second, k);
  }
  env.drain();
  size_t next = 0;
  keep_looking(env, keys, &next);
  env.run(2000);
  double off = lookup_rate(env, 100000);
  aging_on(env, 64);
  env.run(2000);
  double on = lookup_rate(env, 100000);
  env.tick = nullptr;
  env.drain();
  double target = 1.0 - 1.0 / 64;
  env.checks.note("lookups per cycle, no commands: %.5f with sweeping off (target 1), %.5f with SWEEP_INTERVAL 64 "
                  "(target %.5f)", off, on, target);
  env.checks.check(off >= 1.0, "lookup rate %.5f with sweeping off", off);
  env.checks.check(on >= target, "lookup rate %.5f with sweeping on", on);
}

void perf_latency(FlowEnv& env) {
  start(env, 2);
  Key key = random_key(env.rng());
  env.command(OpInsert, 0, key, 1);
  env.drain();
  env.latency.clear();
  for (unsigned k = 0; k < 200; k++) {
    env.lookup(k % 2, k % 3 ? key : random_key(env.rng()));
    env.drain();
    env.run(env.range(0, 20));
  }
  uint64_t worst = *std::max_element(env.latency.begin(), env.latency.end());
  uint64_t best = *std::min_element(env.latency.begin(), env.latency.end());
  env.checks.note("request handshake to result TVALID: %llu to %llu cycles (target 12)",
                  static_cast<unsigned long long>(best), static_cast<unsigned long long>(worst));
  env.checks.check(worst <= 12, "latency %llu cycles", static_cast<unsigned long long>(worst));
}

void perf_insert_rate(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned target = kWays * env.params.depth * 80 / 100;
  unsigned sent = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  unsigned done = 0;
  env.on_commit = [&](const CommandRecord& record, const Response& response, const Placement&) {
    if (record.index == 0) first = record.accepted;
    if (response.status == CmdOk && ++done == target) last = env.cycle();
  };
  env.tick = [&] {
    if (sent < target + 64 && env.commands_waiting() < 16) {
      env.command(OpInsert, static_cast<unsigned>(env.rng()() % env.params.tenants), random_key(env.rng()), sent++);
    }
  };
  env.wait_until([&] { return done >= target; }, 64ull * target, "the table to reach 80%");
  env.tick = nullptr;
  env.drain();
  double per_insert = double(last - first) / target;
  env.checks.note("INSERTs of new keys from 0%% to 80%% full: %.2f cycles each over %u (target 16)", per_insert,
                  target);
  env.checks.check(per_insert <= 16.0, "%.2f cycles per INSERT", per_insert);
}

void perf_lookup_share(FlowEnv& env) {
  start(env, all_tenants(env));
  unsigned slots = kWays * env.params.depth;
  std::vector<TenantKey> keys;
  for (unsigned k = 0; k < 256; k++) keys.push_back({k % env.params.tenants, random_key(env.rng())});
  for (const TenantKey& key : keys) env.command(OpInsert, key.first, key.second, 1);
  std::vector<TenantKey> churn = fill(env, slots / 2, [&] { return static_cast<unsigned>(env.rng()() % env.params.tenants); });
  size_t next = 0;
  keep_looking(env, keys, &next);
  env.run(2000);
  double alone = lookup_rate(env, 50000);

  auto lookups = env.tick;
  size_t victim = 0;
  uint64_t commits_before = env.responses_seen;
  env.tick = [&] {
    lookups();
    while (env.commands_waiting() < 16) {
      TenantKey& old = churn[victim++ % churn.size()];
      env.command(OpDelete, old.first, old.second);
      old.second = random_key(env.rng());
      env.command(OpInsert, old.first, old.second, 2);
    }
  };
  env.run(2000);
  double shared = lookup_rate(env, 50000);
  uint64_t commits = env.responses_seen - commits_before;
  env.tick = nullptr;
  env.drain();
  double share = double(env.model.cmd_weight()) / (env.model.cmd_weight() + env.model.lookup_weight());
  double fall = 1.0 - shared / alone;
  env.checks.note("lookup rate %.4f alone, %.4f with commands backlogged (%llu commits): fall %.4f, update share %.4f",
                  alone, shared, static_cast<unsigned long long>(commits), fall, share);
  env.checks.check(fall <= share, "lookup rate fell by %.4f, more than the update share %.4f", fall, share);
}

// Edge cases of the statuses, the pass count, the quotas and the sweep pause

// PASSES against the passes the model counts for the commits since a mark,
// taken on a quiet block. Commands that need no search make exactly the
// model's passes; a search can also leave passes of later nodes in the
// pipeline, so there the model's count is a lower bound.
struct PassMark {
  uint64_t made = 0;
  uint64_t needed = 0;
  std::vector<uint64_t> statuses;
};

PassMark pass_mark(FlowEnv& env) {
  return {env.read_counter(reg::global_stat(StatPasses), false), env.model.global_stat(StatPasses), env.status_seen};
}

uint64_t pass_check(FlowEnv& env, const PassMark& mark, const char* what) {
  uint64_t made = env.read_counter(reg::global_stat(StatPasses), false) - mark.made;
  uint64_t needed = env.model.global_stat(StatPasses) - mark.needed;
  bool searched = env.model.last_placement().search_passes > 0;
  std::string statuses;
  for (unsigned s = 0; s < 7; s++) {
    if (env.status_seen[s] > mark.statuses[s]) statuses += std::string(statuses.empty() ? "" : "/") + cmd_status_name(s);
  }
  env.checks.check(searched ? made >= needed : made == needed, "%s (%s): PASSES rose by %llu, expected %s%llu", what,
                   statuses.c_str(), static_cast<unsigned long long>(made), searched ? "at least " : "",
                   static_cast<unsigned long long>(needed));
  return made;
}

// Runs one command alone and checks the passes it made
uint64_t passes_of(FlowEnv& env, unsigned opcode, unsigned tenant, const Key& key, uint64_t action = 0) {
  PassMark mark = pass_mark(env);
  env.command(opcode, tenant, key, action);
  env.drain();
  char what[64];
  std::snprintf(what, sizeof(what), "op %u of tenant %u", opcode, tenant);
  return pass_check(env, mark, what);
}

// Matrix rows that make way w's index the key bits [w IdxW, (w + 1) IdxW),
// with the tenant rows zero, so that a key's four candidates are four fields
// of its first word and do not depend on its tenant
void field_matrices(FlowEnv& env) {
  unsigned bits = env.params.index_bits;
  for (unsigned w = 0; w < kWays; w++) {
    for (unsigned b = 0; b < bits; b++) env.write(reg::matrix(w, w * bits + b), 1u << b);
  }
}

Key field_key(FlowEnv& env, const std::array<unsigned, kWays>& index, uint64_t serial) {
  Key key;
  for (unsigned w = 0; w < kWays; w++) key.word[0] |= uint64_t(index[w]) << (w * env.params.index_bits);
  key.word[1] = serial;
  return key;
}

std::array<unsigned, kWays> random_fields(FlowEnv& env) {
  std::array<unsigned, kWays> index;
  for (unsigned& i : index) i = static_cast<unsigned>(env.range(0, env.params.depth - 1));
  return index;
}

Key random_field_key(FlowEnv& env, uint64_t serial) { return field_key(env, random_fields(env), serial); }

// The candidate checks of the breadth-first search of the interface
// specification for a key whose candidates are all taken, with nodes made up
// to the given level and no early end. A check at level L is a free slot that
// would end the search with L moves.
struct SearchCheck {
  Location slot;
  unsigned level;
};

std::vector<SearchCheck> search_checks(const FlowWays& ways, unsigned tenant, const Key& key, unsigned depth) {
  struct Node {
    Location at;
    int parent;
    unsigned level;
  };
  std::vector<Node> nodes;
  auto candidate = ways.candidates(tenant, key);
  for (unsigned w = 0; w < kWays; w++) nodes.push_back({{w, candidate[w]}, -1, 1});
  std::vector<SearchCheck> checks;
  for (size_t n = 0; n < nodes.size(); n++) {
    const Node node = nodes[n];
    const Slot& occupant = ways.at(node.at);
    auto next = ways.candidates(occupant.tenant, occupant.key);
    for (unsigned v = 0; v < kWays; v++) {
      if (v == node.at.way) continue;
      Location target{v, next[v]};
      bool on_chain = false;
      for (int a = static_cast<int>(n); a >= 0; a = nodes[a].parent) on_chain |= nodes[a].at == target;
      if (on_chain) continue;
      checks.push_back({target, node.level});
      if (node.level < depth && ways.at(target).valid) nodes.push_back({target, static_cast<int>(n), node.level + 1});
    }
  }
  return checks;
}

// A taken slot whose entry, once deleted, leaves key a chain of exactly
// `moves` moves and none shorter: checked at that level of the search, at no
// lower one, and not one of the key's own candidates. For moves above five the
// search of the specification must then answer FULL.
std::optional<Location> slot_at_depth(const FlowWays& ways, unsigned tenant, const Key& key, unsigned moves) {
  std::vector<SearchCheck> checks = search_checks(ways, tenant, key, moves);
  auto own = ways.candidates(tenant, key);
  for (const SearchCheck& check : checks) {
    if (check.level != moves || own[check.slot.way] == check.slot.index) continue;
    bool lower = false;
    for (const SearchCheck& other : checks) lower |= other.level < moves && other.slot == check.slot;
    if (lower) continue;
    FlowWays trial = ways;
    trial.write(check.slot, Slot{});
    Placement placement = trial.place(tenant, key);
    bool wanted = moves <= kMaxMoves ? placement.status == CmdOk && placement.moves == moves
                                     : placement.status == CmdFull;
    if (wanted) return check.slot;
  }
  return std::nullopt;
}

void read_global_counters(FlowEnv& env) {
  for (unsigned counter = 0; counter < GlobalStats; counter++) {
    if (counter != StatPasses) env.read_counter(reg::global_stat(counter));
  }
}

// Every slot taken by one tenant: QUOTA at ENTRY_LIMIT before any search,
// EXISTS ahead of QUOTA, NOT_FOUND, FULL after the whole search of 484 nodes
// for the owner and for another tenant, a chain of exactly five moves into
// the last free slot, and FULL where the only chain needs six
void cmd_full_table(FlowEnv& env) {
  start(env, 0, false);
  field_matrices(env);
  env.enable_tenant(0);
  env.enable_tenant(1);
  unsigned depth = env.params.depth;
  uint64_t serial = 1;

  // Way by way: a key whose lower ways are full lands at its index in way w
  std::vector<Key> held;
  for (unsigned w = 0; w < kWays; w++) {
    unsigned next = 0;
    env.wait_until(
        [&] {
          while (next < depth && env.commands_waiting() < 16) {
            std::array<unsigned, kWays> index = random_fields(env);
            index[w] = next++;
            held.push_back(field_key(env, index, serial++));
            env.command(OpInsert, 0, held.back(), serial);
          }
          return next == depth;
        },
        64ull * depth + 10000, "a way to fill");
    env.drain();
  }
  env.checks.check(env.model.ways().occupied() == kWays * depth && env.status_seen[CmdOk] == kWays * depth,
                   "%u of %u slots taken, %llu INSERTs answered OK", env.model.ways().occupied(), kWays * depth,
                   static_cast<unsigned long long>(env.status_seen[CmdOk]));
  check_counts(env);

  // At ENTRY_LIMIT (4 x D at reset) with four taken candidates: QUOTA, one
  // pass and no search, so no FULL cause and no DEPTH_FULL
  Key fresh = random_field_key(env, serial++);
  passes_of(env, OpInsert, 0, fresh, 1);
  env.checks.check(env.status_seen[CmdQuota] == 1, "INSERT at ENTRY_LIMIT on a full table not answered QUOTA");
  env.read(reg::kErrStatus);
  env.read_counter(reg::global_stat(StatDepthFull));

  // EXISTS comes before QUOTA; the UPDATE and the NOT_FOUNDs of absent keys
  // and of another tenant's key make one pass each
  Key present = held[2 * depth + 5];
  passes_of(env, OpInsert, 0, present, 2);
  passes_of(env, OpUpdate, 0, present, 3);
  passes_of(env, OpDelete, 0, random_field_key(env, serial++));
  passes_of(env, OpUpdate, 0, random_field_key(env, serial++), 4);
  passes_of(env, OpDelete, 1, present);

  // FULL for another tenant, whose candidates are the same slots, and then
  // for the owner once its limit is raised
  uint64_t made = passes_of(env, OpInsert, 1, fresh, 5);
  unsigned nodes = env.model.last_placement().search_passes;
  env.checks.note("FULL on the full table: %u search nodes, PASSES rose by %llu", nodes,
                  static_cast<unsigned long long>(made));
  env.checks.check(nodes > 400, "the search on the full table has only %u nodes", nodes);
  env.read(reg::kErrStatus);
  env.read(reg::kErrTenant);
  env.write(reg::kErrStatus, 7);
  env.write(reg::tenant(0, reg::kEntryLimit), 0xffff);
  passes_of(env, OpInsert, 0, fresh, 6);
  env.read(reg::kErrStatus);
  env.read(reg::kErrTenant);
  env.write(reg::kErrStatus, 7);
  env.checks.check(env.status_seen[CmdFull] == 2, "%llu FULL responses, expected 2",
                   static_cast<unsigned long long>(env.status_seen[CmdFull]));

  // One free slot that only a chain of five moves reaches
  Key five = random_field_key(env, serial++);
  std::optional<Location> slot = slot_at_depth(env.model.ways(), 0, five, 5);
  if (env.checks.check(slot.has_value(), "no slot found at level 5 of the search")) {
    Slot victim = env.model.ways().at(*slot);
    env.command(OpDelete, 0, victim.key);
    env.drain();
    Placement placement = env.model.ways().place(0, five);
    std::vector<TenantKey> watched = {{0, five}};
    for (const Move& move : placement.chain) watched.push_back({0, env.model.ways().at(move.from).key});
    unsigned moves = 0;
    env.on_commit = [&](const CommandRecord& record, const Response& response, const Placement&) {
      if (record.command.key == five) moves = response.moves;
    };
    PassMark mark = pass_mark(env);
    size_t next = 0;
    keep_looking(env, watched, &next);
    env.run(8);
    env.command(OpInsert, 0, five, 7);
    env.wait_until([&] { return env.commands_in_flight() == 0; }, 4000, "the INSERT with five moves");
    env.run(8);
    env.tick = nullptr;
    env.drain();
    env.on_commit = nullptr;
    pass_check(env, mark, "INSERT with five moves");
    env.checks.check(moves == 5, "INSERT into the slot at level 5 made %u moves, expected 5", moves);
  }

  // One free slot that only a chain of six moves reaches: FULL, table kept
  Key six = random_field_key(env, serial++);
  slot = slot_at_depth(env.model.ways(), 0, six, 6);
  if (env.checks.check(slot.has_value(), "no slot found at level 6 of the search")) {
    Slot victim = env.model.ways().at(*slot);
    env.command(OpDelete, 0, victim.key);
    env.drain();
    uint64_t full_before = env.status_seen[CmdFull];
    passes_of(env, OpInsert, 0, six, 8);
    env.checks.check(env.status_seen[CmdFull] == full_before + 1,
                     "INSERT whose only chain has six moves (free slot way %u index %u) not answered FULL", slot->way,
                     slot->index);
    env.read(reg::kErrStatus);
    env.lookup(0, victim.key);
    env.lookup(0, six);
    // The slot is still free: a key with that candidate takes it at once
    std::array<unsigned, kWays> index = random_fields(env);
    index[slot->way] = slot->index;
    passes_of(env, OpInsert, 0, field_key(env, index, serial++), 9);
  }

  for (unsigned k = 0; k < 256; k++) env.lookup(0, held[env.rng()() % held.size()]);
  env.drain();
  check_counts(env);
  read_global_counters(env);
  for (unsigned t = 0; t < 2; t++) {
    for (unsigned counter : {StatInserts, StatInsertFails, StatDeletes}) env.read_counter(reg::stat(t, counter));
  }
}

// One key in four tenants on the same four slots (zero matrices put every key
// at index 0 of every way): each tenant's INSERT, UPDATE, DELETE and lookup
// must find its own entry only. BAD_OPCODE and DISABLED make no pass, the rest
// one each, and with the response stream held the block takes ten commands.
void cmd_tenant_duplicates(FlowEnv& env) {
  start(env, 4, false);
  Key key = random_key(env.rng());
  Key other = random_key(env.rng());
  auto look_all = [&](const Key& k) {
    for (unsigned t = 0; t < 4; t++) env.lookup(t, k);
    env.drain();
  };

  passes_of(env, OpInsert, 0, key, 0x10);
  look_all(key);
  for (unsigned t = 1; t < 4; t++) passes_of(env, OpInsert, t, key, 0x10 + t);
  env.checks.check(env.status_seen[CmdOk] == 4, "the same key in four tenants: %llu of 4 INSERTs answered OK",
                   static_cast<unsigned long long>(env.status_seen[CmdOk]));
  look_all(key);
  passes_of(env, OpUpdate, 2, key, 0x22);
  look_all(key);
  passes_of(env, OpDelete, 0, key);
  look_all(key);
  passes_of(env, OpInsert, 3, key, 0x33);
  passes_of(env, OpDelete, 0, key);
  passes_of(env, OpUpdate, 0, key, 0x44);
  passes_of(env, OpInsert, 0, other, 0x50);
  // Four taken candidates and no chain: FULL for tenant 1
  passes_of(env, OpInsert, 1, other, 0x51);
  env.read(reg::kErrTenant);
  look_all(other);

  // No pass: BAD_OPCODE of an enabled tenant, DISABLED of a disabled one
  // (ahead of EXISTS and NOT_FOUND), and a tenant of T or above
  passes_of(env, OpBad, 0, other);
  env.enable_tenant(3, false);
  passes_of(env, OpInsert, 3, key, 0x66);
  passes_of(env, OpDelete, 3, key);
  passes_of(env, OpUpdate, 3, other, 0x67);
  passes_of(env, OpBad, 3, key);
  if (env.params.tenants < 16) passes_of(env, OpInsert, 9, other, 0x68);
  look_all(key);
  env.enable_tenant(3);
  look_all(key);

  // Ten commands with the response stream held: eight queued, two answered
  // and waiting for the stream. Commands accepted and not committed clear
  // STATUS.CMD_IDLE.
  env.response_ready_rate = 0;
  uint64_t accepted = env.commands_accepted;
  for (unsigned k = 0; k < 14; k++) {
    unsigned opcode = k % 4;
    unsigned tenant = k % 3;
    env.command(opcode, tenant, k % 2 ? key : random_key(env.rng()), 0x700 + k);
  }
  wait_intake_stop(env);
  uint64_t taken = env.commands_accepted - accepted;
  env.checks.check(taken == 10, "%llu commands taken with the response stream held, expected ten",
                   static_cast<unsigned long long>(taken));
  uint32_t status = env.read(reg::kStatus, false);
  env.checks.check((status & 3) == 1, "STATUS 0x%x with commands queued behind a held response stream, expected "
                   "READY and not CMD_IDLE", status);
  env.response_ready_rate = 1;
  env.drain();
  check_counts(env);
  read_global_counters(env);
  for (unsigned t = 0; t < 4; t++) {
    for (unsigned counter : {StatLookups, StatHits, StatMisses, StatInserts, StatInsertFails, StatDeletes}) {
      env.read_counter(reg::stat(t, counter));
    }
  }
}

// Result buffer quotas across tenants without credits. With every GUARANTEED
// at 8 the shared pool is P = B - 8T. Tenant a's SHARED of P/2 stops it at
// 8 + P/2 with pool left over; tenant b then takes the rest of the pool; tenant
// c still gets its guarantee from an empty pool, and a tenant with credits
// is not held up. A QUOTA write is refused when the sum over every tenant of
// max(GUARANTEED, in use) would pass B, so a guarantee may rise to what its
// tenant holds and no further. The ingress space bit means room for two more
// lookups, and a full ingress queue holds TREADY low.
void tenant_shared_quota(FlowEnv& env) {
  const unsigned a = 1, b = 2, c = 3;
  unsigned buffer = env.params.result_entries;
  unsigned guaranteed = 8;
  unsigned pool = buffer - guaranteed * env.params.tenants;
  unsigned shared_a = pool / 2;
  for (unsigned t : {a, b, c}) env.credit_auto[t] = false;
  start(env, 4, false);
  for (unsigned t = 0; t < env.params.tenants; t++) env.write(reg::tenant(t, reg::kQuota), guaranteed | buffer << 16);
  env.write(reg::tenant(a, reg::kQuota), guaranteed | shared_a << 16);
  std::vector<uint64_t> lookups_before(env.params.tenants);
  for (unsigned t : {a, b, c}) lookups_before[t] = env.read_counter(reg::stat(t, StatLookups), false);
  auto admitted = [&](unsigned t) { return env.read_counter(reg::stat(t, StatLookups), false) - lookups_before[t]; };
  auto send = [&](unsigned t, unsigned count) {
    for (unsigned k = 0; k < count; k++) env.lookup(t, random_key(env.rng()));
    env.run(4 * count + 200);
  };
  auto space = [&](unsigned t) { return (env.pins().ingress_space >> t) & 1; };
  std::vector<unsigned> in_use(env.params.tenants, 0);
  auto hold = [&](unsigned t, unsigned count) {
    in_use[t] = count;
    env.model.set_in_use(t, count);
  };

  // Tenant a up to G + SHARED, two left in its ingress queue, then three and four
  send(a, guaranteed + shared_a + 2);
  env.checks.check(admitted(a) == guaranteed + shared_a, "tenant %u: %llu lookups entered, expected G %u + SHARED %u",
                   a, static_cast<unsigned long long>(admitted(a)), guaranteed, shared_a);
  hold(a, guaranteed + shared_a);
  env.read(reg::kSharedInUse);
  env.checks.check(space(a) == 1, "tenant %u with two lookups in its ingress queue: ingress space bit clear", a);
  send(a, 1);
  env.checks.check(space(a) == 0, "tenant %u with three lookups in its ingress queue: ingress space bit set", a);
  send(a, 1);
  env.checks.check(space(a) == 0 && env.lookups_waiting() == 0,
                   "tenant %u with four lookups in its ingress queue: space bit %u, %zu lookups not taken", a, space(a),
                   env.lookups_waiting());
  env.checks.check(admitted(a) == guaranteed + shared_a, "tenant %u: %llu lookups entered after its queue filled", a,
                   static_cast<unsigned long long>(admitted(a)));

  // Credit transfers naming a tenant of T and above are ignored, including
  // those whose low bits name tenant a
  if (env.params.tenants < 16) {
    for (unsigned t = a + env.params.tenants; t < 16; t += env.params.tenants) env.give_credit(t, 3);
    env.run(200);
    env.checks.check(env.results_by_tenant[a] == 0 && admitted(a) == guaranteed + shared_a,
                     "credits for tenants %u + kT reached tenant %u: %llu results, %llu lookups entered", a, a,
                     static_cast<unsigned long long>(env.results_by_tenant[a]),
                     static_cast<unsigned long long>(admitted(a)));
    env.read(reg::tenant(a, reg::kCredits));
  }

  // Tenant b: its guarantee and the rest of the pool
  send(b, guaranteed + pool - shared_a + 2);
  env.checks.check(admitted(b) == guaranteed + pool - shared_a,
                   "tenant %u: %llu lookups entered, expected G %u and the %u left in the pool", b,
                   static_cast<unsigned long long>(admitted(b)), guaranteed, pool - shared_a);
  hold(b, guaranteed + pool - shared_a);
  env.read(reg::kSharedInUse);

  // Tenant c: its guarantee from an empty pool; tenant 0, with credits, unaffected
  send(c, guaranteed + 2);
  env.checks.check(admitted(c) == guaranteed, "tenant %u with the pool used up: %llu lookups entered, expected G %u", c,
                   static_cast<unsigned long long>(admitted(c)), guaranteed);
  hold(c, guaranteed);
  uint64_t results = env.results_by_tenant[0];
  send(0, 40);
  env.checks.check(env.results_by_tenant[0] == results + 40, "tenant 0 with credits got %llu of 40 results",
                   static_cast<unsigned long long>(env.results_by_tenant[0] - results));
  env.read(reg::kSharedInUse);
  env.checks.check(admitted(a) == guaranteed + shared_a && admitted(b) == guaranteed + pool - shared_a,
                   "tenants %u and %u took more entries after the pool was used up", a, b);

  // QUOTA writes against max(GUARANTEED, in use), whose sum is now B
  env.write(reg::tenant(0, reg::kQuota), (guaranteed + 1) | buffer << 16);
  env.write(reg::tenant(a, reg::kQuota), (guaranteed + shared_a + 1) | shared_a << 16);
  env.write(reg::tenant(a, reg::kQuota), (guaranteed + shared_a) | shared_a << 16);
  env.write(reg::tenant(b, reg::kQuota), 0 | buffer << 16);
  env.write(reg::tenant(0, reg::kQuota), (guaranteed + 1) | buffer << 16);
  for (unsigned t : {0u, a, b}) env.read(reg::tenant(t, reg::kQuota));
  env.run(10);
  env.read(reg::kSharedInUse);
  env.checks.check(admitted(a) == guaranteed + shared_a && admitted(b) == guaranteed + pool - shared_a,
                   "tenant %u or %u took an entry after the quota writes (%llu and %llu entered)", a, b,
                   static_cast<unsigned long long>(admitted(a)), static_cast<unsigned long long>(admitted(b)));

  // One result of c lets one of its lookups in on its guarantee; one result
  // of b frees one shared entry, which exactly one of a, b and c takes (each
  // has a lookup waiting and SHARED to spare)
  env.give_credit(c, 1);
  env.run(200);
  env.checks.check(admitted(c) == guaranteed + 1, "tenant %u: %llu lookups entered after one result, expected %u", c,
                   static_cast<unsigned long long>(admitted(c)), guaranteed + 1);
  uint64_t a_before = admitted(a);
  uint64_t b_before = admitted(b);
  uint64_t c_before = admitted(c);
  env.give_credit(b, 1);
  env.run(200);
  uint64_t more = admitted(a) + admitted(b) + admitted(c) - a_before - b_before - c_before;
  env.checks.check(more == 1, "one shared entry freed, %llu lookups of tenants %u, %u and %u entered",
                   static_cast<unsigned long long>(more), a, b, c);
  hold(a, static_cast<unsigned>(in_use[a] + admitted(a) - a_before));
  hold(b, static_cast<unsigned>(in_use[b] - 1 + admitted(b) - b_before));
  hold(c, static_cast<unsigned>(in_use[c] + admitted(c) - c_before));
  env.read(reg::kSharedInUse);

  // Tenant a's queue is full (or three deep if it took the entry): a lookup
  // beyond four is held at the port
  send(a, admitted(a) > a_before ? 2 : 1);
  env.checks.check(env.lookups_waiting() == 1 && !env.pins().lookup_ready,
                   "a lookup of tenant %u beyond its full ingress queue: %zu waiting, TREADY %d", a,
                   env.lookups_waiting(), env.pins().lookup_ready);

  for (unsigned t : {a, b, c}) env.credit_auto[t] = true;
  env.drain();
  for (unsigned t = 0; t < env.params.tenants; t++) hold(t, 0);
  env.read(reg::kSharedInUse);
  for (unsigned t : {a, b, c}) env.read_counter(reg::stat(t, StatLookups));
  check_counts(env);
}

// New keys of a tenant whose way-0 candidates on the empty table are distinct
// and in [low, high), so that each INSERT lands in way 0 there
std::vector<Key> way0_keys(FlowEnv& env, unsigned tenant, unsigned count, unsigned low, unsigned high,
                           std::set<unsigned>& used) {
  std::vector<Key> keys;
  while (keys.size() < count) {
    Key key = random_key(env.rng());
    unsigned index = env.model.ways().index(0, tenant, key);
    if (index < low || index >= high || !used.insert(index).second) continue;
    keys.push_back(key);
    env.command(OpInsert, tenant, key, 0x900 + keys.size());
  }
  return keys;
}

// The sweeper starts no visit while a removal waits for the event stream, so
// a long hold does not age the entries behind the waiting removal. In way 0,
// tenant 0's idle entries X lie in the first quarter, tenant 2's entries W in
// the second and tenant 1's entries Y, hit all the time, in the second half.
// W ages for two and a half sweeps at AGE_LIMIT 5. Then tenant 2 is disabled
// and its W looked up from then on, which answers DISABLED without reading
// the table and so sets no hit mark, and tenants 0 and 2 get AGE_LIMIT 1
// while the event stream is held. Once the entry count stops falling the
// sweeper must be parked in the first half; Y then gets no hits for
// more than three sweeps' worth of cycles, which are no sweep at all for it,
// and must keep every entry. After the release every X and W, whose ages lie
// above their new limit, must be removed within the bounds.
void aging_sweep_pause(FlowEnv& env) {
  start(env, 3);
  unsigned depth = env.params.depth;
  env.write(reg::tenant(0, reg::kAgeLimit), 0);
  env.write(reg::tenant(1, reg::kAgeLimit), 2);
  env.write(reg::tenant(2, reg::kAgeLimit), 5);
  std::set<unsigned> used;
  std::vector<Key> idle = way0_keys(env, 0, depth / 8, 0, depth / 4, used);
  std::vector<Key> aged = way0_keys(env, 2, 32, depth / 4, depth / 2, used);
  std::vector<Key> hot = way0_keys(env, 1, 32, depth / 2, depth, used);
  env.drain();
  for (const Key& key : idle) env.checks.check(env.model.location(0, key)->way == 0, "an idle key is not in way 0");
  std::vector<TenantKey> looked;
  for (const Key& key : hot) looked.push_back({1, key});
  std::set<TenantKey> removed;
  unsigned repeated = 0;
  bool hot_removed = false;
  env.on_event = [&](const Event& event) {
    if (!removed.insert({event.tenant, event.key}).second) repeated++;
    hot_removed |= event.tenant == 1;
  };

  size_t next = 0;
  keep_looking(env, looked, &next);
  aging_on(env, 4);
  uint64_t sweep = env.model.sweep_cycles();
  env.run(5 * sweep / 2);
  env.checks.check(env.events_seen == 0, "%llu removals within two and a half sweeps, before any limit was reached",
                   static_cast<unsigned long long>(env.events_seen));

  // Disable tenant 2, hold the event stream and lower the limits; wait for
  // the removals to stop
  std::vector<TenantKey> disabled;
  for (const Key& key : aged) disabled.push_back({2, key});
  std::vector<TenantKey> both = looked;
  both.insert(both.end(), disabled.begin(), disabled.end());
  env.enable_tenant(2, false);
  keep_looking(env, both, &next);
  env.event_ready_rate = 0;
  env.write(reg::tenant(0, reg::kAgeLimit), 1);
  env.write(reg::tenant(2, reg::kAgeLimit), 1);
  // X and W fill the first half of way 0, so a sweeper stopped with most of
  // them left stands there, ahead of Y
  uint32_t count = static_cast<uint32_t>(idle.size() + aged.size() + hot.size());
  uint32_t seen = count;
  uint64_t waited = 0;
  for (; waited < 2 * sweep; waited += 1024) {
    env.run(1024);
    uint32_t now = env.read(reg::kEntries, false);
    if (now == seen && now < count) break;
    seen = now;
  }
  uint32_t gone = count - seen;
  env.checks.note("removals stopped after %u of %zu idle entries, %llu cycles after the event stream was held", gone,
                  idle.size() + aged.size(), static_cast<unsigned long long>(waited));
  env.checks.check(gone > 0 && 2 * gone <= idle.size() + aged.size(),
                   "%u of %zu idle entries removed before the removals stopped with the event stream held: the "
                   "sweeper did not stop in the first half of way 0",
                   gone, idle.size() + aged.size());

  // More than three sweeps' worth of cycles with no hit on Y
  keep_looking(env, disabled, &next);
  env.run(3 * sweep + sweep / 4);
  uint32_t after = env.read(reg::kEntries, false);
  env.checks.check(after == seen, "ENTRIES fell from %u to %u while the event stream was held with a removal waiting",
                   seen, after);

  env.event_ready_rate = 1;
  keep_looking(env, both, &next);
  env.wait_until([&] { return env.model.entries(0) == 0 && env.model.entries(2) == 0; }, 2 * sweep,
                 "the idle entries to be removed after the release");
  env.run(sweep / 2);
  env.tick = nullptr;
  env.drain();
  env.checks.check(!hot_removed && env.model.entries(1) == hot.size(),
                   "tenant 1's entries, hit in every sweep, lost %zu of %zu", hot.size() - env.model.entries(1),
                   hot.size());
  env.checks.check(removed.size() == idle.size() + aged.size() && repeated == 0,
                   "%zu removals reported for %zu idle entries, %u reported twice", removed.size(),
                   idle.size() + aged.size(), repeated);
  for (unsigned t = 0; t < 3; t++) env.read_counter(reg::stat(t, StatAged));
  check_counts(env);
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> tests = with_turn_tests({
      {"cmd_status", cmd_status},
      {"cmd_key_sequence", cmd_key_sequence},
      {"cmd_update_during_move", cmd_update_during_move},
      {"cmd_delete_during_move", cmd_delete_during_move},
      {"move_chains", move_chains},
      {"move_chains_random", move_chains_random},
      {"move_zero_slot", move_zero_slot},
      {"random_traffic", random_traffic},
      {"f5_random_aging_placement", f5_random_aging_placement, 3000000},
      {"commit_removal_race", commit_removal_race, 4000000},
      {"commit_slot_reuse", commit_slot_reuse},
      {"commit_after_removal", commit_after_removal},
      {"commit_stale_pass", commit_stale_pass},
      {"commit_search_tail", commit_search_tail},
      {"tenant_entry_limit", tenant_entry_limit},
      {"tenant_no_credits", tenant_no_credits},
      {"tenant_quota_edge", tenant_quota_edge},
      {"tenant_disabled", tenant_disabled},
      {"f3_matrix_write_refused", f3_matrix_write_refused},
      {"f1_hot_key_aging", f1_hot_key_aging},
      {"f4_moved_idle_aging", f4_moved_idle_aging, 4000000},
      {"aging_event_stall", aging_event_stall},
      {"aging_bounds", aging_bounds},
      {"weights_zero_sweep_floor", weights_zero_sweep_floor},
      {"aging_marks_race", aging_marks_race},
      {"aging_moved_marked", aging_moved_marked, 4000000},
      {"reg_reset_values", reg_reset_values},
      {"reg_access", reg_access},
      {"reg_error_timing", reg_error_timing},
      {"reg_counters", reg_counters},
      {"reset_mid_traffic", reset_mid_traffic},
      {"first_cycle_access", first_cycle_access},
      {"f2_fill_one_tenant", f2_fill_one_tenant, 8000000},
      {"f2_fill_all_tenants", f2_fill_all_tenants, 8000000},
      {"perf_lookup_rate", perf_lookup_rate},
      {"perf_latency", perf_latency},
      {"perf_insert_rate", perf_insert_rate},
      {"perf_lookup_share", perf_lookup_share},
      {"cmd_full_table", cmd_full_table},
      {"cmd_tenant_duplicates", cmd_tenant_duplicates},
      {"tenant_shared_quota", tenant_shared_quota},
      {"aging_sweep_pause", aging_sweep_pause},
  });
  return tests;
}

}  // namespace swl::flow
