// Port agents: APB, lookup and result streams, credits and AXI4 memory
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "swl_model.h"
#include "tb_env.h"

// The ready outputs come from flops that rise on the third rising edge after
// rst_ni rises, so the first transfer can complete on the fourth
bool ports_open(const Env& env);

// APB4 requester
struct ApbOp {
  bool write = false;
  uint16_t address = 0;
  uint32_t data = 0;
  unsigned strb = 0xF;
  std::optional<bool> expect_error;
  std::optional<uint32_t> expect_data;
  bool exact_wait = true;  // PREADY in the second access cycle
  bool early = false;       // may start before the ports open after reset
  std::string what;
  std::function<void(bool error, uint32_t data)> done;
};

class ApbDriver : public Agent {
 public:
  ApbDriver(Env& env, unsigned tenants) : env_(env), tenants_(tenants), enabled_(tenants, false) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  void push(const ApbOp& op) { queue_.push_back(op); }
  bool idle() const { return queue_.empty() && phase_ == Phase::Idle; }
  uint64_t completed() const { return completed_; }
  // True from an epoch switch's command handshake to its response
  std::function<bool()> switch_in_flight;
  // Longest PREADY wait of a TENANT_CTRL write that set ENABLE from 0, over
  // all such writes and over those that arrived beside a switch
  unsigned longest_enable_wait = 0;
  unsigned longest_enable_wait_switch = 0;

 private:
  enum class Phase { Idle, Setup, Access };
  bool enabling(const ApbOp& op) const;
  Env& env_;
  unsigned tenants_;
  std::vector<bool> enabled_;   // ENABLE of each tenant as the accepted writes left it
  std::deque<ApbOp> queue_;
  ApbOp current_;
  Phase phase_ = Phase::Idle;
  unsigned access_cycles_ = 0;
  bool beside_switch_ = false;
  uint64_t completed_ = 0;
};

// Lookups from their request handshake to their result TVALID, each with
// the reads the model predicts for it once the bench has predicted it. A
// lookup that no prediction reached counts as unknown. A lookup whose window
// overlaps an update command of its tenant, from the command's handshake to
// its response, may see the tables before or after it, so it counts as one
// that may need no read.
class LookupWindows {
 public:
  explicit LookupWindows(unsigned tenants) : open_(tenants), updates_(tenants, 0) {}
  void accepted(unsigned tenant);
  void predicted(unsigned tenant, size_t reads);
  void result_valid(unsigned tenant, uint64_t cycle);
  void update_accepted(unsigned tenant);
  void update_responded(unsigned tenant);
  void clear();

  // A lookup predicted to need no read, or one of unknown reads, is open in
  // this cycle; a window closing in this cycle still counts
  bool readless_open(uint64_t cycle) const { return readless_ > 0 || readless_closed_ == cycle; }
  bool unknown_open(uint64_t cycle) const { return unknown_ > 0 || unknown_closed_ == cycle; }

 private:
  // Predicted reads of each tenant's open lookups, -1 until predicted
  std::vector<std::deque<int>> open_;
  // Update commands of each tenant between handshake and response
  std::vector<unsigned> updates_;
  void make_readless(int& window);
  uint64_t readless_ = 0;
  uint64_t unknown_ = 0;
  uint64_t readless_closed_ = ~uint64_t{0};
  uint64_t unknown_closed_ = ~uint64_t{0};
};

// Lookup request source
class LookupDriver : public Agent {
 public:
  LookupDriver(Env& env, unsigned tenants) : env_(env), tenants_(tenants) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  void push(const swl::LookupRequest& request) { queue_.push_back(request); }
  // Offered ahead of every request already queued
  void push_front(const swl::LookupRequest& request) { queue_.push_front(request); }
  size_t queued() const { return queue_.size() + (offering_ ? 1 : 0); }
  bool idle() const { return queue_.empty() && !offering_; }

  double gap = 0.0;            // chance of an idle cycle between requests
  bool respect_space = false;  // offer a tenant only while its ingress has space
  std::function<void(const swl::LookupRequest&, uint64_t cycle)> on_accept;
  uint64_t accepted = 0;
  LookupWindows* windows = nullptr;

 private:
  Env& env_;
  unsigned tenants_;
  std::deque<swl::LookupRequest> queue_;
  swl::LookupRequest current_;
  bool offering_ = false;
  unsigned space_ = 0;
};

// Result credits
class CreditDriver : public Agent {
 public:
  CreditDriver(Env& env, unsigned tenants) : env_(env), tenants_(tenants), counters_(tenants, 0) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  void push(unsigned tenant, unsigned count) { queue_.push_back({tenant, count}); }
  // Splits a grant into transfers of at most 255
  void grant(unsigned tenant, unsigned count);
  bool idle() const { return queue_.empty() && !offering_; }
  uint32_t counter(unsigned tenant) const { return counters_.at(tenant); }
  void take(unsigned tenant) { counters_.at(tenant)--; }
  bool overflowed = false;
  uint64_t transfers = 0;
  uint64_t first_transfer_edge = 0;  // edges after reset at the first transfer

 private:
  struct Grant {
    unsigned tenant;
    unsigned count;
  };
  Env& env_;
  unsigned tenants_;
  std::vector<uint32_t> counters_;
  std::deque<Grant> queue_;
  Grant current_{0, 0};
  bool offering_ = false;
};

// Result sink
class ResultMonitor : public Agent {
 public:
  ResultMonitor(Env& env, CreditDriver& credits, unsigned tenants)
      : env_(env), credits_(credits), tenants_(tenants) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  double ready_rate = 1.0;
  bool hold_low = false;
  std::function<void(uint64_t word, uint64_t cycle)> on_result;
  uint64_t received = 0;
  uint64_t first_valid_cycle = 0;  // cycle TVALID was first seen for the current result
  LookupWindows* windows = nullptr;

 private:
  Env& env_;
  CreditDriver& credits_;
  unsigned tenants_;
  bool was_valid_ = false;
  bool was_taken_ = false;
  uint64_t last_word_ = 0;
};

// AXI4 read subordinate serving the model's memory image
struct MemoryOptions {
  unsigned latency_min = 200;
  unsigned latency_max = 400;
  double arready_rate = 1.0;
  double rvalid_gap = 0.0;
  bool reorder = true;
  bool interleave = true;
};

struct ArRecord {
  uint64_t cycle;
  unsigned id;
  uint64_t address;
  // Cycles from the AR handshake to the first cycle the data may be sent
  // (the latency drawn for the read, plus one)
  uint64_t latency = 0;
  unsigned beats = 1;  // ARLEN + 1
};

class AxiMemory : public Agent {
 public:
  AxiMemory(Env& env, const swl::BuildParams& params) : env_(env), params_(params) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  void attach(const swl::MemoryImage* image) { image_ = image; }
  size_t outstanding() const { return reads_.size(); }
  // Reads whose data is due and still waits for the R channel
  size_t waiting() const;
  bool idle() const { return reads_.empty(); }

  MemoryOptions options;
  bool hold_arready = false;
  // Fixed latency for reads of one bucket, to force an order of return
  std::map<uint64_t, unsigned> latency_override;
  // May move the cycles at which the two 32-byte halves of a read are taken
  // from the image, between the AR handshake and the due cycle
  std::function<void(uint64_t address, uint64_t issue, uint64_t due, std::array<uint64_t, 2>& sample_at)>
      plan_halves;
  std::function<void(const ArRecord&)> on_ar;
  std::function<void(unsigned id, uint64_t address, bool last, uint64_t cycle)> on_beat;
  // A beat presented in a cycle with RREADY low
  std::function<void(unsigned id, uint64_t address, uint64_t cycle)> on_stall;
  uint64_t ar_count = 0;
  uint64_t first_arvalid_cycle = 0;  // first cycle of the current ARVALID
  size_t peak_outstanding = 0;

  // RREADY low after reset, counted over the whole test. Each low cycle
  // needs an open window of a lookup predicted to need no read. A cycle with
  // only windows of unknown reads open cannot be checked, so it is counted
  // and fails the test.
  const LookupWindows* windows = nullptr;
  uint64_t rready_low_cycles = 0;
  uint64_t rready_low_unchecked = 0;

  // R channel and AR beat statistics since the last clear
  void clear_statistics();
  uint64_t ar_beats = 0;
  uint64_t r_stall_cycles = 0;     // RVALID high with RREADY low
  std::vector<uint64_t> r_stalls;  // the cycles of those stalls
  unsigned span = 256;             // cycles of the sliding AR beat count
  uint64_t span_peak = 0;          // most AR beats in any span
  uint64_t span_peak_end = 0;      // last cycle of the first span with that count

 private:
  struct Read {
    unsigned id;
    uint64_t address;
    uint64_t due;
    std::array<uint64_t, 2> sample_at;
    std::array<bool, 2> sampled;
    swl::Bucket data;
    unsigned error_beats;
    unsigned next_beat;
    uint64_t order;
  };
  void sample_halves();
  int choose();

  Env& env_;
  const swl::BuildParams& params_;
  const swl::MemoryImage* image_ = nullptr;
  std::vector<Read> reads_;
  int presenting_ = -1;
  uint64_t order_ = 0;
  bool ar_pending_ = false;
  unsigned pending_id_ = 0;
  uint64_t pending_address_ = 0;
  bool arready_ = false;
  std::deque<std::pair<uint64_t, unsigned>> span_ars_;
  uint64_t span_beats_ = 0;
  // In any n consecutive cycles RREADY is low in at most 4 + ceil(n / 4)
  static constexpr uint64_t kRreadyLowBurst = 4;
  static constexpr uint64_t kRreadyLowRefill = 4;
  static constexpr size_t kRreadyLowHistory = 256;
  std::deque<uint64_t> rready_lows_;
  // The beat presented in a cycle with RREADY low
  struct Beat {
    unsigned id;
    std::array<uint32_t, 16> data;
    unsigned resp;
    bool last;
  };
  std::optional<Beat> held_;
};

// Update command source
class UpdateDriver : public Agent {
 public:
  explicit UpdateDriver(Env& env) : env_(env) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  void push(const swl::UpdateCommand& command) { queue_.push_back(command); }
  size_t queued() const { return queue_.size() + (offering_ ? 1 : 0); }
  bool idle() const { return queue_.empty() && !offering_; }

  double gap = 0.0;  // chance of an idle cycle between commands
  std::function<void(const swl::UpdateCommand&, uint64_t cycle)> on_accept;
  uint64_t accepted = 0;

 private:
  Env& env_;
  std::deque<swl::UpdateCommand> queue_;
  swl::UpdateCommand current_;
  bool offering_ = false;
};

// Update response sink
class UpdateResponseMonitor : public Agent {
 public:
  explicit UpdateResponseMonitor(Env& env) : env_(env) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  double ready_rate = 1.0;
  bool hold_low = false;
  std::function<void(uint32_t word, uint64_t cycle)> on_response;
  uint64_t received = 0;

 private:
  Env& env_;
  bool was_valid_ = false;
  bool was_taken_ = false;
  uint32_t last_word_ = 0;
};

// Update progress. While commands are accepted and not yet answered, a
// response must arrive within limit cycles or the test fails and stops. A
// cycle in which held() is true starts the count again, because a test that
// holds a port or a tenant's credits can stall the engine for as long as it
// likes.
class UpdateWatchdog : public Agent {
 public:
  UpdateWatchdog(Env& env, const UpdateDriver& driver, const UpdateResponseMonitor& responses)
      : env_(env), driver_(driver), responses_(responses) {}
  void drive(Pins&) override {}
  void sample(const Pins& pins) override;
  void reset() override;

  // A DELETE waits for a drain of its tenant's lookups, which has no fixed
  // bound under traffic, so the limit is several times the longest wait that
  // the update tests show.
  uint64_t limit = 100000;
  std::function<bool()> held;
  uint64_t longest_wait = 0;

 private:
  Env& env_;
  const UpdateDriver& driver_;
  const UpdateResponseMonitor& responses_;
  uint64_t accepted_ = 0;
  uint64_t received_ = 0;
  uint64_t outstanding_ = 0;
  uint64_t since_ = 0;
  bool fired_ = false;
};

// AXI4 write subordinate. Each 32-byte half of a write reaches the image at
// its own cycle between the last W beat and BVALID, under WSTRB byte by byte.
struct WriteOptions {
  unsigned latency_min = 20;
  unsigned latency_max = 120;
  double awready_rate = 1.0;
  double wready_rate = 1.0;
  double bvalid_gap = 0.0;
  bool reorder = true;  // B of different AWIDs in any order
};

struct WriteRecord {
  uint64_t cycle = 0;
  unsigned id = 0;
  uint64_t address = 0;
  uint64_t strobe = 0;
  swl::Bucket data{};
  bool error = false;
  uint64_t number = 0;  // writes counted from reset
};

class AxiWriteMemory : public Agent {
 public:
  AxiWriteMemory(Env& env, const swl::BuildParams& params) : env_(env), params_(params) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  void reset() override;

  void attach(swl::MemoryImage* image) { image_ = image; }
  size_t outstanding() const { return writes_.size(); }
  bool idle() const { return writes_.empty() && early_beats_.empty(); }

  WriteOptions options;
  bool hold_awready = false;
  bool hold_wready = false;
  bool hold_bvalid = false;
  // Decides at the last W beat whether the write answers SLVERR; such a
  // write leaves the image unchanged
  std::function<bool(const WriteRecord&)> fail;
  std::function<void(const WriteRecord&)> on_write;     // last W beat
  std::function<void(const WriteRecord&)> on_response;  // B handshake
  uint64_t writes = 0;
  uint64_t errors = 0;

 private:
  struct Write {
    WriteRecord record;
    bool address_seen = false;
    unsigned beats = 0;
    bool data_done = false;
    uint64_t due = 0;
    std::array<uint64_t, 2> visible_at{};
    std::array<bool, 2> visible{};
  };
  struct Beat {
    std::array<uint32_t, 16> data;
    uint64_t strobe;
    bool last;
  };
  void take_beat(Write& write, const Beat& beat);
  void publish_halves();
  int choose_response();

  Env& env_;
  const swl::BuildParams& params_;
  swl::MemoryImage* image_ = nullptr;
  std::deque<Write> writes_;
  std::deque<Beat> early_beats_;
  int responding_ = -1;
  bool awready_ = false;
  bool wready_ = false;
  bool aw_pending_ = false;
  unsigned pending_awid_ = 0;
  uint64_t pending_awaddr_ = 0;
  bool w_pending_ = false;
  std::array<uint32_t, 16> pending_wdata_{};
  uint64_t pending_wstrb_ = 0;
};

// Ports with nothing to do yet, and the reset behaviour of every port
class PortMonitor : public Agent {
 public:
  explicit PortMonitor(Env& env) : env_(env) {}
  void drive(Pins& pins) override;
  void sample(const Pins& pins) override;
  // The update agents drive the update ports and write channels instead
  bool update_agents = false;
  // BREADY belongs to the write channels, which have nothing to do yet;
  // only the reset test holds it to the timing of the other readies
  bool check_bready = false;

 private:
  Env& env_;
};
