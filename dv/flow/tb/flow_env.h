// Clock loop, agents and scoreboard of the flow table harness
#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "flow_dut.h"
#include "flow_model.h"

namespace swl::flow {

class Checks {
 public:
  explicit Checks(std::string test) : test_(std::move(test)) {}

  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void pass() { passed_++; }

  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }
  const std::string& test() const { return test_; }
  uint64_t cycle = 0;

 private:
  std::string test_;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  uint64_t printed_ = 0;
};

// Thrown when a test runs past its cycle budget
struct Watchdog {
  std::string what;
};

struct LookupRecord {
  unsigned tenant = 0;
  Key key;
  unsigned tag = 0;
  uint64_t accepted = 0;
  uint32_t seq_low = 0;
  bool enabled = false;
};

struct ResultRecord {
  LookupRecord lookup;
  unsigned status = 0;
  uint64_t action = 0;
  uint64_t cycle = 0;
  // Index of the first command accepted after the result left
  uint64_t command_after = 0;
  bool enabled = false;
};

// A tenant configuration that a write replaced, for commits in flight across it
struct ConfigChange {
  uint64_t cycle = 0;
  unsigned tenant = 0;
  TenantConfig before;
};

struct CommandRecord {
  Command command;
  uint64_t accepted = 0;
  uint64_t index = 0;
};

// A response or an event, waiting for its turn in commit sequence order
struct CommitRecord {
  bool removal = false;
  CommandRecord command;
  Response response;
  Event event;
  uint64_t cycle = 0;
};

// Age bookkeeping of one entry, for the aging bounds
struct AgeTrack {
  uint64_t touch_early = 0;
  uint64_t touch_late = 0;
  unsigned moves = 0;
  uint64_t stall_at_touch = 0;
  uint64_t events_at_touch = 0;
  // Longest span between two touches that the entry may have gone without a hit
  uint64_t longest_gap = 0;
  bool touched = false;
};

class FlowEnv {
 public:
  FlowEnv(FlowDut& dut, Checks& checks, FlowBuild build, uint64_t seed);

  FlowModel model;
  const FlowParams& params;

  // Clock
  void step();
  void run(uint64_t cycles);
  bool wait_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t range(uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng_); }

  // Reset and initialization
  void reset(unsigned cycles = 2);
  // Reset of the block alone, for a requester that is not reset. In the next
  // cycle rst_ni falls after the outputs were sampled and before the rising
  // edge. Returns the outputs from before the fall, and pins() then holds
  // those seen between the fall and the edge. rst_ni stays low until end_reset().
  FlowPins step_reset_fall();
  void end_reset();
  bool wait_ready();
  bool ready() const { return ready_; }

  // Traffic
  void lookup(unsigned tenant, const Key& key);
  void command(unsigned opcode, unsigned tenant, const Key& key, uint64_t action = 0);
  size_t lookups_waiting() const { return lookup_queue_.size(); }
  size_t commands_waiting() const { return command_queue_.size(); }
  size_t commands_in_flight() const { return command_queue_.size() + in_flight_.size(); }
  size_t lookups_in_flight() const;
  bool quiet() const;
  // Waits until every lookup has its result and every command its commit
  bool drain(uint64_t limit = 200000);
  // Waits for the commands only, with lookups still running
  bool drain_commands(uint64_t limit = 200000);

  // Registers
  uint32_t read(unsigned address, bool check = true);
  // APB requester pins as a test drives them, cycle by cycle
  void apb_drive(bool select, bool enable, bool write, unsigned address, uint32_t data = 0);
  bool write(unsigned address, uint32_t data, unsigned strobe = 0xf, int expect_error = -1);
  void enable_tenant(unsigned tenant, bool enable = true);
  void random_matrices();
  uint64_t read_counter(unsigned address, bool check = true);

  // Port behaviour
  double lookup_rate = 1.0;
  // Streams offer nothing before these cycles
  uint64_t command_start = 0;
  uint64_t lookup_start = 0;
  uint64_t credit_start = 0;
  double command_rate = 1.0;
  double result_ready_rate = 1.0;
  double response_ready_rate = 1.0;
  double event_ready_rate = 1.0;
  std::vector<bool> credit_auto;
  unsigned credit_low_water = 64;
  unsigned credit_count_low = 64;
  unsigned credit_count_high = 255;
  void give_credit(unsigned tenant, unsigned count);
  std::vector<uint64_t> credits;

  // Observations
  uint64_t lookups_accepted = 0;
  uint64_t results_seen = 0;
  uint64_t commands_accepted = 0;
  uint64_t responses_seen = 0;
  uint64_t events_seen = 0;
  uint64_t event_stall_cycles = 0;
  uint64_t apb_cycles = 0;
  uint64_t last_apb_cycle = 0;
  const FlowPins& pins() const { return pins_; }
  std::vector<uint64_t> results_by_tenant;
  std::vector<uint64_t> status_seen = std::vector<uint64_t>(8, 0);
  std::vector<uint64_t> moves_seen = std::vector<uint64_t>(8, 0);
  std::vector<uint64_t> lookup_status_seen = std::vector<uint64_t>(4, 0);
  uint64_t result_stall_cycles = 0;
  uint64_t response_stall_cycles = 0;
  uint64_t bad_tenant_lookups = 0;
  uint64_t resets = 0;
  uint64_t commits_across_config = 0;
  uint64_t credit_saturations = 0;
  uint64_t removals_before_command = 0;
  uint64_t commands_before_removal = 0;
  // One line of what the run reached, for the cover points of the test plan
  void report_cover();
  std::vector<uint64_t> latency;
  std::function<void()> tick;
  std::function<void(const CommandRecord&, const Response&, const Placement&)> on_commit;
  std::function<void(const Event&)> on_event;
  std::function<void(const ResultRecord&)> on_result;
  uint64_t cycle_limit = 3000000;
  // Handshakes of cycles below this are printed
  uint64_t trace_cycles = 0;
  uint64_t aging_epoch = 0;
  bool check_aging = true;
  // Set when a removal's slot could have been taken by the hit mark of a former occupant
  uint64_t aging_slack = 1024;
  // The sweeper waits while its removal queue is full, so each removal after
  // an entry's last hit may stretch the sweeps by up to this many cycles
  uint64_t removal_cycles = 64;

  std::map<std::pair<unsigned, Key>, AgeTrack> age;
  Checks& checks;

 private:
  void drive();
  void sample();
  void clock_edge();
  void hold_reset();
  void apply_commits();
  void apply(const CommitRecord& record);
  void resolve_results(bool final);
  bool check_result(const ResultRecord& record, uint32_t seq_high);
  void record_value(unsigned tenant, const Key& key, uint32_t seq, std::optional<uint64_t> value);
  void check_aging_bounds();
  void clear_traffic();
  void touch(unsigned tenant, const Key& key, uint64_t early, uint64_t late);
  TenantConfig config_at(unsigned tenant, uint64_t cycle) const;
  Response commit_in_flight(const CommandRecord& record, const Response& seen, uint64_t responded);

  FlowDut& dut_;
  FlowPins pins_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  // Last commit on each slot, for the removal and command races
  struct SlotTouch {
    bool removal = false;
    uint64_t cycle = 0;
  };
  std::map<std::pair<unsigned, unsigned>, SlotTouch> slot_touch_;
  void touch_slot(unsigned way, unsigned index, bool removal);
  bool ready_ = false;
  uint64_t reset_release_ = 0;
  int assertion_errors_ = 0;

  // Lookup and result ports
  std::deque<LookupRecord> lookup_queue_;
  bool lookup_offered_ = false;
  unsigned next_tag_ = 0;
  std::vector<std::deque<LookupRecord>> pending_;
  std::deque<ResultRecord> unresolved_;
  std::map<std::pair<unsigned, Key>, std::vector<std::pair<uint32_t, std::optional<uint64_t>>>> history_;
  bool result_held_ = false;
  uint64_t result_first_valid_ = 0;
  std::array<uint32_t, 3> result_last_{};

  // Credits
  std::deque<std::pair<unsigned, unsigned>> credit_queue_;
  bool credit_offered_ = false;
  unsigned credit_tenant_ = 0;
  unsigned credit_count_ = 0;
  unsigned credit_next_ = 0;

  // Commands, responses and events
  std::deque<CommandRecord> command_queue_;
  bool command_offered_ = false;
  std::deque<CommandRecord> in_flight_;
  std::vector<uint32_t> command_seq_;
  std::map<uint32_t, CommitRecord> commits_;
  bool response_held_ = false;
  std::array<uint32_t, 3> response_last_{};
  bool event_held_ = false;
  std::array<uint32_t, 14> event_last_{};

  // Tenant configuration history
  std::vector<ConfigChange> config_changes_;
};

std::string key_text(const Key& key);

}  // namespace swl::flow
