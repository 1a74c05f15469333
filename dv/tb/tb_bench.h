// Block-level bench: agents, reference model and the checks that join them
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "swl_model.h"
#include "tb_agents.h"
#include "tb_env.h"

struct LookupRecord {
  swl::LookupRequest request;
  swl::Prediction prediction;
  uint64_t accept_cycle = 0;
};

class Bench {
 public:
  Bench(Dut& dut, Checks& checks, swl::Build build, uint64_t seed);

  // Reset of the block and of every partner, then the reset values of the
  // bench's mirrors
  void reset(unsigned cycles = 8);
  // Takes a configuration and starts empty tables for it
  void use_config(const swl::Config& config);
  // Programs the configuration over APB and loads the filter words
  bool program(bool every_filter_word = false);
  void load_filters(bool every_word);

  // Blocking register access; checks PSLVERR against the expectation
  bool write(uint16_t address, uint32_t data, bool expect_error = false,
             const std::string& what = "", unsigned strb = 0xF);
  uint32_t read(uint16_t address, std::optional<uint32_t> expect = {},
                std::optional<bool> expect_error = false, const std::string& what = "");
  bool apb_wait();

  void send(const swl::LookupRequest& request) { lookups.push(request); }
  // Waits for every result, no read outstanding and a quiet AR channel
  bool drain(uint64_t limit = 400000);
  bool quiet(unsigned cycles = 64, uint64_t limit = 200000);
  // One lookup with nothing else in flight; returns its record
  std::optional<LookupRecord> serial(const swl::LookupRequest& request, bool check_reads = true);

  void check_read_totals();
  // A 48-bit counter read as its LO word, then its HI word
  uint64_t read_counter(unsigned tenant, swl::Stat stat, const std::string& what = "");
  // Lookups, reads and false-positive reads of every tenant against the
  // model; only valid once the traffic has drained
  void check_statistics();
  void clear_statistics(unsigned tenant);
  // Reads ERR_STATUS, compares it with the causes the traffic must have
  // raised, checks irq_o against IRQ_MASK and clears it
  void check_err_status(uint32_t irq_mask = 0);
  int tenant_of(uint64_t address) const;
  void explain_read(const ArRecord& read, unsigned tenant);
  unsigned tenants() const { return params.tenants; }

  swl::LookupRequest request(unsigned tenant, unsigned family, const swl::Key& key);

  swl::Build build;
  const swl::BuildParams& params;
  Checks& checks;
  Env env;
  CreditDriver credits;
  ResultMonitor results;
  LookupDriver lookups;
  ApbDriver apb;
  AxiMemory memory;
  PortMonitor ports;
  LookupWindows windows;

  swl::Config config;
  std::unique_ptr<swl::TableBuilder> tables;
  std::unique_ptr<swl::Scoreboard> scoreboard;
  std::vector<uint64_t> reads_seen;
  // Predicted minus observed reads per bucket
  std::map<uint64_t, int64_t> read_balance;
  std::deque<swl::LookupRequest> history;
  std::vector<swl::LookupRequest> suspects;
  // Filter words last loaded with a non-zero value; RAMs keep them across resets
  std::set<std::pair<unsigned, unsigned>> loaded_words;
  uint32_t expected_errors = 0;
  std::deque<LookupRecord> accepted;
  bool keep_records = false;
  std::vector<ArRecord> captured;
  bool capture = false;
  uint16_t next_tag = 0;
};

// Memory bound in lookups per cycle: one read per cycle on the large build's
// R channel and one beat per cycle on the small one's
double memory_bound(const Bench& b, double mean_reads);

// Two requests of every backlogged tenant wait at the source, and credits
// are topped up long before any tenant runs short. The owner counts inside
// the measurement window through the count hooks, and the on_ hooks belong
// to the measurement that owns the run.
class BacklogSource {
 public:
  // Weights of zero act as one; idle names a tenant that is not backlogged
  BacklogSource(Bench& b, std::vector<uint32_t> weights, int idle);
  virtual ~BacklogSource();
  BacklogSource(const BacklogSource&) = delete;
  BacklogSource& operator=(const BacklogSource&) = delete;

  virtual swl::LookupRequest next_request(unsigned tenant) = 0;
  void run(uint64_t warmup, uint64_t cycles);
  bool in_window(uint64_t cycle) const { return cycle >= window_start && cycle < window_end; }
  double weight_share(unsigned tenant) const;

  Bench& b;
  std::mt19937_64 rng;
  std::vector<uint32_t> weights;
  std::vector<bool> backlogged;
  uint64_t window_start = 0;
  uint64_t window_end = 0;

  std::function<void()> on_tick;
  std::function<void(const LookupRecord&, uint64_t)> on_accept;
  std::function<void(const ArRecord&, int tenant)> on_ar;
  std::function<void(unsigned id, bool last, uint64_t cycle)> on_beat;
  std::function<void(uint64_t word, uint64_t cycle)> on_result;

 protected:
  // Guarantees in proportion to the weights, nothing shared
  void share_contexts(swl::Config& config) const;
  // Once the configuration is programmed and the memory set up
  void start_sources();

  // Lookups and results inside the window, every AR and last R beat, and
  // every cycle before on_tick. A result has its lookup's cycles only where
  // an accepted lookup of its tenant was waiting.
  virtual void count_lookup(unsigned tenant, const LookupRecord& record) = 0;
  virtual void count_result(unsigned tenant, std::optional<uint64_t> lookup_cycles) = 0;
  virtual void count_read(const ArRecord& record, int tenant) = 0;
  virtual void count_last_beat(unsigned id, uint64_t cycle) {}
  virtual void sample() {}

 private:
  std::vector<unsigned> queued_;
  std::vector<std::deque<uint64_t>> accept_cycles_;
  bool hooked_ = false;
  std::function<void(const swl::LookupRequest&, uint64_t)> saved_accept_;
  std::function<void(uint64_t, uint64_t)> saved_result_;
  std::function<void(const ArRecord&)> saved_ar_;
  std::function<void(unsigned, uint64_t, bool, uint64_t)> saved_beat_;
};
