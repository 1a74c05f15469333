// Flow table harness: clock loop, port agents and the scoreboard
#include "flow_env.h"

#include <algorithm>
#include <cstdio>

namespace swl::flow {

void Checks::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("%s: ", test_.c_str());
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

void Checks::fail(const char* format, ...) {
  failed_++;
  if (printed_++ >= 40) return;
  va_list args;
  va_start(args, format);
  std::printf("FAIL %s @%llu: ", test_.c_str(), static_cast<unsigned long long>(cycle));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

bool Checks::check(bool condition, const char* format, ...) {
  if (condition) {
    passed_++;
    return true;
  }
  failed_++;
  if (printed_++ < 40) {
    va_list args;
    va_start(args, format);
    std::printf("FAIL %s @%llu: ", test_.c_str(), static_cast<unsigned long long>(cycle));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  return false;
}

std::string key_text(const Key& key) {
  char text[48];
  std::snprintf(text, sizeof(text), "%016llx..%016llx", static_cast<unsigned long long>(key.word[4]),
                static_cast<unsigned long long>(key.word[0]));
  return text;
}

FlowEnv::FlowEnv(FlowDut& dut, Checks& checks_in, FlowBuild build, uint64_t seed)
    : model(build), params(model.params()), checks(checks_in), dut_(dut), rng_(seed) {
  credit_auto.assign(params.tenants, true);
  credits.assign(params.tenants, 0);
  pending_.assign(params.tenants, {});
  results_by_tenant.assign(params.tenants, 0);
  pins_.rst_n = false;
  run(2);
  pins_.rst_n = true;
  reset_release_ = cycle_;
}

// Clock

void FlowEnv::step() {
  if (cycle_ >= cycle_limit) throw Watchdog{"cycle limit reached"};
  if (tick) tick();
  drive();
  dut_.settle(pins_);
  sample();
  clock_edge();
}

void FlowEnv::clock_edge() {
  dut_.edge();
  cycle_++;
  checks.cycle = cycle_;
  int errors = dut_.assertion_errors();
  if (errors != assertion_errors_) {
    checks.fail("%d assertion failure(s) in the design", errors - assertion_errors_);
    assertion_errors_ = errors;
  }
}

void FlowEnv::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool FlowEnv::wait_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  checks.fail("timed out after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
  throw Watchdog{what};
}

// Reset

void FlowEnv::clear_traffic() {
  lookup_queue_.clear();
  lookup_offered_ = false;
  for (auto& queue : pending_) queue.clear();
  unresolved_.clear();
  history_.clear();
  result_held_ = false;
  credit_queue_.clear();
  credit_offered_ = false;
  std::fill(credits.begin(), credits.end(), 0);
  command_queue_.clear();
  command_offered_ = false;
  in_flight_.clear();
  command_seq_.clear();
  commits_.clear();
  response_held_ = false;
  event_held_ = false;
  age.clear();
  commands_accepted = 0;
  config_changes_.clear();
}

void FlowEnv::reset(unsigned cycles) {
  pins_.psel = false;
  pins_.penable = false;
  hold_reset();
  run(cycles);
  end_reset();
}

void FlowEnv::hold_reset() {
  resets++;
  pins_.rst_n = false;
  clear_traffic();
  model.reset();
  ready_ = false;
}

void FlowEnv::end_reset() {
  clear_traffic();
  pins_.rst_n = true;
  reset_release_ = cycle_;
  aging_epoch = cycle_;
}

FlowPins FlowEnv::step_reset_fall() {
  if (cycle_ >= cycle_limit) throw Watchdog{"cycle limit reached"};
  if (tick) tick();
  drive();
  dut_.settle(pins_);
  sample();
  FlowPins before = pins_;
  hold_reset();
  dut_.set_reset(pins_);
  clock_edge();
  return before;
}

bool FlowEnv::wait_ready() {
  wait_until([&] { return ready_; }, params.depth + 2000, "initialization");
  uint64_t took = cycle_ - reset_release_;
  return checks.check(took >= params.depth, "ready %llu cycles after reset, before every slot can be cleared",
                      static_cast<unsigned long long>(took));
}

// Traffic

void FlowEnv::lookup(unsigned tenant, const Key& key) {
  LookupRecord record;
  record.tenant = tenant;
  record.key = key;
  record.tag = next_tag_++ & 0xffff;
  lookup_queue_.push_back(record);
}

void FlowEnv::command(unsigned opcode, unsigned tenant, const Key& key, uint64_t action) {
  CommandRecord record;
  record.command.opcode = opcode;
  record.command.tenant = tenant;
  record.command.key = key;
  record.command.action = action & kActionMask;
  record.command.tag = next_tag_++ & 0xffff;
  command_queue_.push_back(record);
}

void FlowEnv::give_credit(unsigned tenant, unsigned count) { credit_queue_.push_back({tenant, count}); }

size_t FlowEnv::lookups_in_flight() const {
  size_t count = lookup_queue_.size();
  for (const auto& queue : pending_) count += queue.size();
  return count;
}

bool FlowEnv::quiet() const {
  return lookups_in_flight() == 0 && command_queue_.empty() && in_flight_.empty() && commits_.empty();
}

bool FlowEnv::drain(uint64_t limit) {
  bool done = wait_until([&] { return quiet(); }, limit, "the traffic to drain");
  resolve_results(true);
  return done;
}

bool FlowEnv::drain_commands(uint64_t limit) {
  return wait_until([&] { return command_queue_.empty() && in_flight_.empty() && commits_.empty(); }, limit,
                    "the commands to drain");
}

void FlowEnv::report_cover() {
  auto list = [](const std::vector<uint64_t>& values, size_t count) {
    std::string text;
    for (size_t i = 0; i < count; i++) text += (i ? "/" : "") + std::to_string(values[i]);
    return text;
  };
  checks.note("cover: statuses %s, moves %s, lookups %s, %llu events, stall cycles result %llu response %llu "
              "event %llu, %llu bad-tenant lookups, %llu resets, %llu commits across a configuration write",
              list(status_seen, 7).c_str(), list(moves_seen, kMaxMoves + 1).c_str(),
              list(lookup_status_seen, 3).c_str(), static_cast<unsigned long long>(events_seen),
              static_cast<unsigned long long>(result_stall_cycles),
              static_cast<unsigned long long>(response_stall_cycles),
              static_cast<unsigned long long>(event_stall_cycles), static_cast<unsigned long long>(bad_tenant_lookups),
              static_cast<unsigned long long>(resets), static_cast<unsigned long long>(commits_across_config));

  // Test plan cover points
  static const char* const status_names[7] = {"ok", "exists", "not_found", "full", "quota", "disabled",
                                               "bad_opcode"};
  for (unsigned i = 0; i < 7; i++) dut_.cover(std::string("status_") + status_names[i], status_seen[i]);
  for (unsigned i = 0; i <= kMaxMoves; i++) dut_.cover("insert_moves_" + std::to_string(i), moves_seen[i]);
  uint64_t moved = 0;
  for (unsigned i = 1; i <= kMaxMoves; i++) moved += moves_seen[i];
  dut_.cover("full_moves_removals_one_run", status_seen[CmdFull] && moved && events_seen);
  dut_.cover("removal_then_command_same_slot", removals_before_command);
  dut_.cover("command_then_removal_same_slot", commands_before_removal);
  dut_.cover("event_stream_held", event_stall_cycles);
  dut_.cover("result_stream_held", result_stall_cycles);
  dut_.cover("response_stream_held", response_stall_cycles);
  dut_.cover("lookup_bad_tenant", bad_tenant_lookups);
  dut_.cover("reset_under_traffic", resets);
  dut_.cover("commit_across_config_write", commits_across_config);
  dut_.cover("credit_saturation", credit_saturations);
}

// A removal and a command commit on one slot within this many cycles of each other
static constexpr uint64_t kRaceWindow = 64;

void FlowEnv::touch_slot(unsigned way, unsigned index, bool removal) {
  auto found = slot_touch_.find({way, index});
  if (found != slot_touch_.end() && cycle_ - found->second.cycle <= kRaceWindow && found->second.removal != removal) {
    if (removal) {
      commands_before_removal++;
    } else {
      removals_before_command++;
    }
  }
  slot_touch_[{way, index}] = {removal, cycle_};
}

// Port agents

void FlowEnv::drive() {
  FlowPins& p = pins_;

  // Lookups
  if (!lookup_offered_ && !lookup_queue_.empty() && cycle_ >= lookup_start && uniform() < lookup_rate) {
    lookup_offered_ = true;
  }
  p.lookup_valid = lookup_offered_;
  if (lookup_offered_) {
    const LookupRecord& record = lookup_queue_.front();
    p.lookup_data.fill(0);
    for (unsigned w = 0; w < 5; w++) set_field(p.lookup_data, 64 * w, 64, record.key.word[w]);
    set_field(p.lookup_data, 320, 16, record.tag);
    set_field(p.lookup_data, 336, 4, record.tenant);
  }
  p.result_ready = uniform() < result_ready_rate;

  // Credits
  if (!credit_offered_ && cycle_ >= credit_start) {
    if (!credit_queue_.empty()) {
      credit_tenant_ = credit_queue_.front().first;
      credit_count_ = credit_queue_.front().second;
      credit_offered_ = true;
    } else {
      for (unsigned i = 0; i < params.tenants; i++) {
        unsigned t = (credit_next_ + i) % params.tenants;
        if (credit_auto[t] && credits[t] < credit_low_water) {
          credit_tenant_ = t;
          credit_count_ = static_cast<unsigned>(range(credit_count_low, credit_count_high));
          credit_offered_ = true;
          credit_next_ = t + 1;
          break;
        }
      }
    }
  }
  p.credit_valid = credit_offered_;
  p.credit_tenant = credit_tenant_;
  p.credit_count = credit_count_;

  // Commands
  if (!command_offered_ && !command_queue_.empty() && cycle_ >= command_start && uniform() < command_rate) {
    command_offered_ = true;
  }
  p.cmd_valid = command_offered_;
  if (command_offered_) {
    const Command& command = command_queue_.front().command;
    p.cmd_data.fill(0);
    for (unsigned w = 0; w < 5; w++) set_field(p.cmd_data, 64 * w, 64, command.key.word[w]);
    set_field(p.cmd_data, 320, 48, command.action);
    set_field(p.cmd_data, 368, 16, command.tag);
    set_field(p.cmd_data, 384, 4, command.tenant);
    set_field(p.cmd_data, 388, 2, command.opcode);
  }
  p.rsp_ready = uniform() < response_ready_rate;
  p.event_ready = uniform() < event_ready_rate;
}

void FlowEnv::sample() {
  FlowPins& p = pins_;

  // Nothing moves until initialization is done
  if (!ready_ && p.rst_n) {
    if (p.credit_ready) {
      ready_ = true;
    } else {
      if (p.lookup_ready || p.cmd_ready || p.pready || p.result_valid || p.rsp_valid || p.event_valid) {
        checks.fail("a port is active during initialization (lookup %d cmd %d pready %d result %d rsp %d event %d)",
                    p.lookup_ready, p.cmd_ready, p.pready, p.result_valid, p.rsp_valid, p.event_valid);
      }
    }
  } else if (ready_ && p.rst_n && !p.credit_ready) {
    checks.fail("credit ready low after initialization");
  }

  // Lookup handshake
  if (p.lookup_valid) {
    const LookupRecord& offered = lookup_queue_.front();
    if (ready_ && offered.tenant < params.tenants && ((p.ingress_space >> offered.tenant) & 1) && !p.lookup_ready) {
      checks.fail("lookup of tenant %u refused while its ingress space bit is set", offered.tenant);
    }
    if (p.lookup_ready) {
      LookupRecord record = offered;
      lookup_queue_.pop_front();
      lookup_offered_ = false;
      record.accepted = cycle_;
      lookups_accepted++;
      if (cycle_ < trace_cycles) {
        std::printf("@%llu lookup tenant %u tag %u key %s\n", static_cast<unsigned long long>(cycle_), record.tenant,
                    record.tag, key_text(record.key).c_str());
      }
      if (record.tenant >= params.tenants) {
        bad_tenant_lookups++;
        model.count_bad_tenant(record.tenant);
      } else {
        record.seq_low = model.next_seq();
        record.enabled = model.tenant(record.tenant).enable;
        pending_[record.tenant].push_back(record);
      }
    }
  }

  // Results
  if (p.result_valid) {
    if (result_held_ && p.result_data != result_last_) checks.fail("result TDATA changed while TVALID was held");
    if (!result_held_) result_first_valid_ = cycle_;
    unsigned tenant = static_cast<unsigned>(get_field(p.result_data, 16, 4));
    if (tenant < params.tenants && credits[tenant] == 0 && !result_held_) {
      checks.fail("result of tenant %u offered without a credit", tenant);
    }
    result_held_ = !p.result_ready;
    result_last_ = p.result_data;
    if (!p.result_ready) result_stall_cycles++;
    if (p.result_ready) {
      ResultRecord record;
      unsigned tag = static_cast<unsigned>(get_field(p.result_data, 0, 16));
      record.status = static_cast<unsigned>(get_field(p.result_data, 20, 2));
      record.action = get_field(p.result_data, 22, 48);
      record.cycle = cycle_;
      record.command_after = commands_accepted;
      results_seen++;
      if (cycle_ < trace_cycles) {
        std::printf("@%llu result tenant %u tag %u status %u action %llx\n", static_cast<unsigned long long>(cycle_),
                    tenant, tag, record.status, static_cast<unsigned long long>(record.action));
      }
      if (tenant >= params.tenants || pending_[tenant].empty()) {
        checks.fail("result of tenant %u tag %u with no lookup waiting", tenant, tag);
      } else {
        record.lookup = pending_[tenant].front();
        pending_[tenant].pop_front();
        checks.check(record.lookup.tag == tag, "tenant %u result tag %u, expected %u (request order)", tenant, tag,
                     record.lookup.tag);
        checks.check(get_field(p.result_data, 70, 2) == 0, "result reserved bits set");
        if (credits[tenant] > 0) credits[tenant]--;
        results_by_tenant[tenant]++;
        latency.push_back(result_first_valid_ - record.lookup.accepted);
        record.enabled = model.tenant(tenant).enable;
        if (record.status == LookupHit) touch(tenant, record.lookup.key, record.lookup.accepted, cycle_);
        model.count_lookup(tenant, record.status);
        lookup_status_seen[std::min(record.status, 3u)]++;
        if (on_result) on_result(record);
        unresolved_.push_back(record);
      }
    }
  } else {
    result_held_ = false;
  }

  // Credits
  if (p.credit_valid && p.credit_ready) {
    credit_offered_ = false;
    if (!credit_queue_.empty()) credit_queue_.pop_front();
    if (credit_tenant_ < params.tenants) {
      uint64_t total = credits[credit_tenant_] + credit_count_;
      if (total > 0xffff) {
        total = 0xffff;
        credit_saturations++;
        model.count_credit_overflow(credit_tenant_);
      }
      credits[credit_tenant_] = total;
    }
  }

  // Commands
  if (p.cmd_valid && p.cmd_ready) {
    CommandRecord record = command_queue_.front();
    command_queue_.pop_front();
    command_offered_ = false;
    record.accepted = cycle_;
    record.index = commands_accepted++;
    if (cycle_ < trace_cycles) {
      std::printf("@%llu command op %u tenant %u tag %u key %s\n", static_cast<unsigned long long>(cycle_),
                  record.command.opcode, record.command.tenant, record.command.tag, key_text(record.command.key).c_str());
    }
    in_flight_.push_back(record);
  }

  // Responses
  if (p.rsp_valid) {
    if (response_held_ && p.rsp_data != response_last_) checks.fail("response TDATA changed while TVALID was held");
    response_held_ = !p.rsp_ready;
    response_last_ = p.rsp_data;
    if (!p.rsp_ready) response_stall_cycles++;
    if (p.rsp_ready) {
      responses_seen++;
      CommitRecord record;
      Response& response = record.response;
      response.tag = static_cast<unsigned>(get_field(p.rsp_data, 0, 16));
      response.tenant = static_cast<unsigned>(get_field(p.rsp_data, 16, 4));
      response.status = static_cast<unsigned>(get_field(p.rsp_data, 20, 3));
      response.way = static_cast<unsigned>(get_field(p.rsp_data, 23, 2));
      response.index = static_cast<unsigned>(get_field(p.rsp_data, 25, 12));
      response.moves = static_cast<unsigned>(get_field(p.rsp_data, 37, 3));
      response.seq = static_cast<uint32_t>(get_field(p.rsp_data, 40, 32));
      record.cycle = cycle_;
      if (cycle_ < trace_cycles) {
        std::printf("@%llu response tag %u status %s way %u index %u moves %u seq %u\n",
                    static_cast<unsigned long long>(cycle_), response.tag, cmd_status_name(response.status),
                    response.way, response.index, response.moves, response.seq);
      }
      if (in_flight_.empty()) {
        checks.fail("response tag %u with no command outstanding", response.tag);
      } else {
        record.command = in_flight_.front();
        in_flight_.pop_front();
        checks.check(response.tag == record.command.command.tag && response.tenant == record.command.command.tenant,
                     "response tag %u tenant %u, expected tag %u tenant %u (command order)", response.tag,
                     response.tenant, record.command.command.tag, record.command.command.tenant);
        command_seq_.push_back(response.seq);
        if (response.seq < model.next_seq() || commits_.count(response.seq)) {
          checks.fail("response carries sequence number %u twice or late", response.seq);
        } else {
          commits_[response.seq] = record;
        }
      }
    }
  } else {
    response_held_ = false;
  }

  // Events
  if (p.event_valid) {
    if (event_held_ && p.event_data != event_last_) checks.fail("event TDATA changed while TVALID was held");
    event_held_ = !p.event_ready;
    event_last_ = p.event_data;
    if (!p.event_ready) event_stall_cycles++;
    if (p.event_ready) {
      events_seen++;
      CommitRecord record;
      record.removal = true;
      Event& event = record.event;
      for (unsigned w = 0; w < 5; w++) event.key.word[w] = get_field(p.event_data, 64 * w, 64);
      event.action = get_field(p.event_data, 320, 48);
      event.tenant = static_cast<unsigned>(get_field(p.event_data, 368, 4));
      event.way = static_cast<unsigned>(get_field(p.event_data, 372, 2));
      event.index = static_cast<unsigned>(get_field(p.event_data, 374, 12));
      event.seq = static_cast<uint32_t>(get_field(p.event_data, 386, 32));
      checks.check(get_field(p.event_data, 418, 6) == 0, "event reserved bits set");
      if (cycle_ < trace_cycles) {
        std::printf("@%llu event tenant %u way %u index %u seq %u key %s\n", static_cast<unsigned long long>(cycle_),
                    event.tenant, event.way, event.index, event.seq, key_text(event.key).c_str());
      }
      record.cycle = cycle_;
      if (event.seq < model.next_seq() || commits_.count(event.seq)) {
        checks.fail("event carries sequence number %u twice or late", event.seq);
      } else {
        commits_[event.seq] = record;
      }
    }
  } else {
    event_held_ = false;
  }

  apply_commits();
  resolve_results(false);
  if ((cycle_ & 4095) == 0) check_aging_bounds();
}

// Scoreboard

void FlowEnv::apply_commits() {
  for (;;) {
    auto it = commits_.find(model.next_seq());
    if (it == commits_.end()) break;
    CommitRecord record = it->second;
    commits_.erase(it);
    apply(record);
  }
}

// A hit can be seen before the INSERT's response reaches the model, so the
// track is made here too and merged when the INSERT is applied
void FlowEnv::touch(unsigned tenant, const Key& key, uint64_t early, uint64_t late) {
  AgeTrack& track = age[{tenant, key}];
  if (track.touched) track.longest_gap = std::max(track.longest_gap, late - std::min(late, track.touch_early));
  track.touched = true;
  track.touch_early = std::max(track.touch_early, early);
  track.touch_late = std::max(track.touch_late, late);
  track.moves = 0;
  track.stall_at_touch = event_stall_cycles;
  track.events_at_touch = events_seen;
}

void FlowEnv::record_value(unsigned tenant, const Key& key, uint32_t seq, std::optional<uint64_t> value) {
  history_[{tenant, key}].push_back({seq, value});
}

void FlowEnv::apply(const CommitRecord& record) {
  if (record.removal) {
    const Event& seen = record.event;
    Event expected;
    bool held = model.remove({seen.way, seen.index}, seen.tenant, &expected);
    if (!checks.check(held, "event seq %u removes way %u index %u of tenant %u, which the model has empty or "
                            "held by another tenant", seen.seq, seen.way, seen.index, seen.tenant)) {
      return;
    }
    checks.check(seen.key == expected.key && seen.action == expected.action,
                 "event seq %u at way %u index %u: key %s action %llx, expected key %s action %llx", seen.seq,
                 seen.way, seen.index, key_text(seen.key).c_str(), static_cast<unsigned long long>(seen.action),
                 key_text(expected.key).c_str(), static_cast<unsigned long long>(expected.action));
    record_value(seen.tenant, expected.key, seen.seq, std::nullopt);

    // Aging bounds of the removed entry
    auto it = age.find({seen.tenant, expected.key});
    if (check_aging && it != age.end()) {
      const AgeTrack& track = it->second;
      unsigned limit = model.tenant(seen.tenant).age_limit;
      uint64_t sweep = model.sweep_cycles();
      if (track.touch_early >= aging_epoch) {
        if (limit == 0 || !model.sweep_enable()) {
          checks.fail("entry of tenant %u removed with aging off", seen.tenant);
        } else {
          // Removal is wrong only if the entry was never idle for limit - 1 sweeps
          uint64_t idle = std::max(track.longest_gap, record.cycle - track.touch_early);
          checks.check(idle >= (limit - 1) * sweep,
                       "entry of tenant %u removed, though never more than %llu cycles without a hit (%u sweeps of "
                       "%llu)",
                       seen.tenant, static_cast<unsigned long long>(idle), limit - 1,
                       static_cast<unsigned long long>(sweep));
        }
      }
    }
    age.erase({seen.tenant, expected.key});
    touch_slot(seen.way, seen.index, true);
    if (on_event) on_event(seen);
    return;
  }

  const Command& command = record.command.command;
  const Response& seen = record.response;
  Response expected = commit_in_flight(record.command, seen, record.cycle);
  Placement placement = model.last_placement();
  status_seen[std::min(seen.status, 7u)]++;
  if (seen.status == CmdOk || seen.status == CmdExists) touch_slot(seen.way, seen.index, false);
  if (seen.status == CmdOk && command.opcode == OpInsert) moves_seen[std::min(seen.moves, 7u)]++;
  bool located = expected.status == CmdOk || expected.status == CmdExists;
  bool good = seen.status == expected.status && seen.moves == expected.moves &&
              (located ? seen.way == expected.way && seen.index == expected.index : seen.way == 0 && seen.index == 0);
  checks.check(good,
               "command seq %u op %u tenant %u key %s: status %s way %u index %u moves %u, expected %s way %u "
               "index %u moves %u",
               seen.seq, command.opcode, command.tenant, key_text(command.key).c_str(), cmd_status_name(seen.status),
               seen.way, seen.index, seen.moves, cmd_status_name(expected.status), expected.way, expected.index,
               expected.moves);

  if (expected.status == CmdOk) {
    unsigned tenant = command.tenant;
    if (command.opcode == OpInsert) {
      record_value(tenant, command.key, expected.seq, command.action);
      for (const Move& move : placement.chain) {
        const Slot& moved = model.ways().at(move.to);
        auto it = age.find({moved.tenant, moved.key});
        if (it != age.end()) it->second.moves++;
      }
      // A new entry starts one age step ahead of a hit one, and a move back
      // behind the sweeper can take another step early, so for the lower
      // bound the INSERT counts as a hit one sweep before it
      uint64_t sweep = model.sweep_cycles();
      touch(tenant, command.key, record.command.accepted - std::min(record.command.accepted, sweep), record.cycle);
    } else if (command.opcode == OpUpdate) {
      record_value(tenant, command.key, expected.seq, command.action);
      auto it = age.find({tenant, command.key});
      if (it != age.end()) it->second.moves++;
    } else {
      record_value(tenant, command.key, expected.seq, std::nullopt);
      age.erase({tenant, command.key});
    }
  }
  if (on_commit) on_commit(record.command, seen, placement);
}

TenantConfig FlowEnv::config_at(unsigned tenant, uint64_t cycle) const {
  for (const ConfigChange& change : config_changes_) {
    if (change.tenant == tenant && change.cycle > cycle) return change.before;
  }
  return model.tenant(tenant);
}

// When the tenant's configuration changed between the command's handshake and
// its response, the commit may have seen either, so every configuration of
// that span is tried and the one that matches the response is kept
Response FlowEnv::commit_in_flight(const CommandRecord& record, const Response& seen, uint64_t responded) {
  unsigned tenant = record.command.tenant;
  if (tenant >= params.tenants) return model.commit(record.command);
  std::vector<TenantConfig> options = {config_at(tenant, record.accepted)};
  for (const ConfigChange& change : config_changes_) {
    if (change.tenant == tenant && change.cycle > record.accepted && change.cycle <= responded) {
      options.push_back(config_at(tenant, change.cycle));
    }
  }
  if (options.size() == 1) return model.commit(record.command);
  commits_across_config++;

  TenantConfig now = model.tenant(tenant);
  for (const TenantConfig& option : options) {
    FlowModel trial = model;
    trial.tenant(tenant) = option;
    Response expected = trial.commit(record.command);
    if (expected.status == seen.status && expected.way == seen.way && expected.index == seen.index &&
        expected.moves == seen.moves) {
      model = trial;
      model.tenant(tenant) = now;
      return expected;
    }
  }
  model.tenant(tenant) = options.back();
  Response expected = model.commit(record.command);
  model.tenant(tenant) = now;
  return expected;
}

bool FlowEnv::check_result(const ResultRecord& record, uint32_t seq_high) {
  const LookupRecord& lookup = record.lookup;
  bool may_be_disabled = !lookup.enabled || !record.enabled;
  bool may_be_enabled = lookup.enabled || record.enabled;
  if (record.status == LookupDisabled) {
    return checks.check(may_be_disabled && record.action == 0,
                        "lookup of tenant %u tag %u answered DISABLED (action %llx) with the tenant enabled",
                        lookup.tenant, lookup.tag, static_cast<unsigned long long>(record.action));
  }
  if (record.status != LookupHit && record.status != LookupMiss) {
    return checks.check(false, "lookup of tenant %u tag %u has status %u", lookup.tenant, lookup.tag, record.status);
  }
  if (!checks.check(may_be_enabled, "lookup of tenant %u tag %u answered %s with the tenant disabled", lookup.tenant,
                    lookup.tag, record.status == LookupHit ? "HIT" : "MISS")) {
    return false;
  }

  // Values the key held from the request to the result
  std::vector<std::optional<uint64_t>> allowed{std::nullopt};
  auto it = history_.find({lookup.tenant, lookup.key});
  if (it != history_.end()) {
    for (const auto& [seq, value] : it->second) {
      if (seq < lookup.seq_low) {
        allowed[0] = value;
      } else if (seq < seq_high) {
        allowed.push_back(value);
      }
    }
  }
  std::optional<uint64_t> got;
  if (record.status == LookupHit) got = record.action;
  bool found = std::find(allowed.begin(), allowed.end(), got) != allowed.end();
  if (record.status == LookupMiss && record.action != 0) found = false;
  return checks.check(found,
                      "lookup of tenant %u key %s (tag %u, accepted @%llu, result @%llu): %s %llx, not a value the "
                      "key held in between (held before: %s %llx)",
                      lookup.tenant, key_text(lookup.key).c_str(), lookup.tag,
                      static_cast<unsigned long long>(lookup.accepted), static_cast<unsigned long long>(record.cycle),
                      record.status == LookupHit ? "HIT" : "MISS", static_cast<unsigned long long>(record.action),
                      allowed[0] ? "HIT" : "MISS", static_cast<unsigned long long>(allowed[0].value_or(0)));
}

void FlowEnv::resolve_results(bool final) {
  while (!unresolved_.empty()) {
    const ResultRecord& record = unresolved_.front();
    uint32_t seq_high;
    if (record.command_after < command_seq_.size()) {
      seq_high = command_seq_[record.command_after];
    } else if (final) {
      seq_high = model.next_seq();
    } else {
      break;
    }
    if (model.next_seq() < seq_high) break;
    check_result(record, seq_high);
    unresolved_.pop_front();
  }
}

void FlowEnv::check_aging_bounds() {
  if (!check_aging || !model.sweep_enable() || !ready_) return;
  uint64_t sweep = model.sweep_cycles();
  for (auto it = age.begin(); it != age.end();) {
    unsigned limit = model.tenant(it->first.first).age_limit;
    const AgeTrack& track = it->second;
    uint64_t stalled = event_stall_cycles - track.stall_at_touch;
    uint64_t bound = (limit + 1 + track.moves + (stalled ? 1 : 0)) * sweep + stalled + aging_slack +
                     (events_seen - track.events_at_touch) * removal_cycles;
    uint64_t base = std::max(track.touch_late, aging_epoch);
    if (!model.value(it->first.first, it->first.second)) {
      // Left over from a hit whose entry has gone since
      it = age.erase(it);
    } else if (limit != 0 && cycle_ > base + bound) {
      checks.fail("entry of tenant %u key %s not removed %llu cycles after its last hit (bound %llu, %u moves)",
                  it->first.first, key_text(it->first.second).c_str(),
                  static_cast<unsigned long long>(cycle_ - base), static_cast<unsigned long long>(bound),
                  track.moves);
      it = age.erase(it);
    } else {
      ++it;
    }
  }
}

// Registers

uint32_t FlowEnv::read(unsigned address, bool check) {
  bool ready_at_start = ready_;
  pins_.psel = true;
  pins_.penable = false;
  pins_.pwrite = false;
  pins_.paddr = address;
  pins_.pstrb = 0;
  pins_.pprot = 0;
  step();
  pins_.penable = true;
  unsigned access = 0;
  do {
    step();
    access++;
    apb_cycles++;
  } while (!pins_.pready && access < params.depth + 4000);
  uint32_t data = pins_.prdata;
  bool error = pins_.pslverr;
  last_apb_cycle = cycle_ - 1;
  pins_.psel = false;
  pins_.penable = false;
  if (!pins_.pready) {
    checks.fail("APB read of 0x%04x got no PREADY", address);
    throw Watchdog{"APB read"};
  }
  if (ready_at_start) checks.check(access == 2, "APB read of 0x%04x took %u access cycles, expected 2", address, access);
  for (unsigned t = 0; t < params.tenants; t++) model.set_credits(t, static_cast<unsigned>(credits[t]));
  ApbResult expected = model.apb_read(address);
  if (cycle_ < trace_cycles) {
    std::printf("@%llu APB read 0x%04x: 0x%08x%s\n", static_cast<unsigned long long>(last_apb_cycle), address, data,
                error ? " PSLVERR" : "");
  }
  if (check) {
    if (expected.error_known) {
      checks.check(error == expected.error, "APB read of 0x%04x: PSLVERR %d, expected %d", address, error,
                   expected.error);
    }
    checks.check((data & expected.mask) == (expected.data & expected.mask),
                 "APB read of 0x%04x: 0x%08x, expected 0x%08x (mask 0x%08x)", address, data, expected.data,
                 expected.mask);
  }
  return data;
}

bool FlowEnv::write(unsigned address, uint32_t data, unsigned strobe, int expect_error) {
  bool ready_at_start = ready_;
  pins_.psel = true;
  pins_.penable = false;
  pins_.pwrite = true;
  pins_.paddr = address;
  pins_.pwdata = data;
  pins_.pstrb = strobe;
  pins_.pprot = 0;
  step();
  // The write decides at the end of its first access cycle
  bool idle = in_flight_.empty();
  pins_.penable = true;
  unsigned access = 0;
  do {
    step();
    access++;
    apb_cycles++;
  } while (!pins_.pready && access < params.depth + 4000);
  bool error = pins_.pslverr;
  pins_.psel = false;
  pins_.penable = false;
  pins_.pwrite = false;
  if (!pins_.pready) {
    checks.fail("APB write of 0x%04x got no PREADY", address);
    throw Watchdog{"APB write"};
  }
  if (ready_at_start) checks.check(access == 2, "APB write of 0x%04x took %u access cycles, expected 2", address, access);

  last_apb_cycle = cycle_ - 1;
  if (cycle_ < trace_cycles) {
    std::printf("@%llu APB write 0x%04x: 0x%08x%s\n", static_cast<unsigned long long>(last_apb_cycle), address, data,
                error ? " PSLVERR" : "");
  }
  bool tenant_register = address >= reg::kTenantBase && address < reg::kTenantBase + reg::kTenantStride * params.tenants;
  unsigned tenant = tenant_register ? (address - reg::kTenantBase) / reg::kTenantStride : 0;
  TenantConfig before = model.tenant(tenant);
  ApbResult expected = model.apb_write(address, data, strobe, idle);
  if (tenant_register && !expected.error) config_changes_.push_back({cycle_, tenant, before});
  bool want = expect_error >= 0 ? expect_error != 0 : expected.error;
  checks.check(error == want, "APB write of 0x%08x to 0x%04x: PSLVERR %d, expected %d", data, address, error, want);
  if (address == reg::kCtrl || address == reg::kSweepInterval ||
      (address >= reg::kTenantBase && address < reg::kMatrixBase &&
       (address - reg::kTenantBase) % reg::kTenantStride == reg::kAgeLimit)) {
    aging_epoch = cycle_;
  }
  return error;
}

void FlowEnv::apb_drive(bool select, bool enable, bool write, unsigned address, uint32_t data) {
  pins_.psel = select;
  pins_.penable = enable;
  pins_.pwrite = write;
  pins_.paddr = address;
  pins_.pwdata = data;
  pins_.pstrb = write ? 0xf : 0;
  pins_.pprot = 0;
}

void FlowEnv::enable_tenant(unsigned tenant, bool enable) { write(reg::tenant(tenant, reg::kTenantCtrl), enable); }

void FlowEnv::random_matrices() {
  for (unsigned w = 0; w < kWays; w++) {
    for (unsigned i = 0; i < kHashRows; i++) {
      write(reg::matrix(w, i), static_cast<uint32_t>(rng_()) & ((1u << params.index_bits) - 1));
    }
  }
}

uint64_t FlowEnv::read_counter(unsigned address, bool check) {
  uint64_t low = read(address, check);
  uint64_t high = read(address + 4, check);
  return low | (high << 32);
}

}  // namespace swl::flow
