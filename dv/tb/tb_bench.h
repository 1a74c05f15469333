// Block-level bench: agents, reference model and the checks that join them
#pragma once

#include <deque>
#include <map>
#include <set>
#include <memory>
#include <optional>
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
