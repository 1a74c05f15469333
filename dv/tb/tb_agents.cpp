#include "tb_agents.h"

#include <algorithm>

bool ports_open(const Env& env) { return !env.in_reset() && env.edges_since_reset() >= 3; }

// APB

void ApbDriver::drive(Pins& pins) {
  if (phase_ == Phase::Idle && !queue_.empty() && !env_.in_reset() &&
      (ports_open(env_) || queue_.front().early)) {
    current_ = queue_.front();
    queue_.pop_front();
    phase_ = Phase::Setup;
    access_cycles_ = 0;
  }
  pins.psel = phase_ != Phase::Idle;
  pins.penable = phase_ == Phase::Access;
  if (phase_ == Phase::Setup) {
    pins.pwrite = current_.write;
    pins.paddr = current_.address;
    pins.pwdata = current_.write ? current_.data : static_cast<uint32_t>(env_.rng()());
    pins.pstrb = current_.write ? current_.strb : 0;
    pins.pprot = static_cast<unsigned>(env_.range(0, 7));
  }
}

void ApbDriver::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  if (phase_ == Phase::Setup) {
    phase_ = Phase::Access;
    return;
  }
  if (phase_ != Phase::Access) return;

  access_cycles_++;
  if (access_cycles_ == 1) beside_switch_ = switch_in_flight && switch_in_flight();
  if (!pins.pready) {
    if (access_cycles_ > 64) {
      checks.fail("APB %s 0x%04x: no PREADY after 64 cycles", current_.write ? "write" : "read",
                  current_.address);
      phase_ = Phase::Idle;
    }
    return;
  }

  const char* kind = current_.write ? "write" : "read";
  if (enabling(current_)) {
    // An enabling write may take T + 4 access cycles, or 2T + 8 when it
    // arrives while a switch is being checked. The checks cannot be seen at
    // the ports, so we allow the longer bound from the switch's command
    // handshake to its response.
    const unsigned limit = beside_switch_ ? 2 * tenants_ + 8 : tenants_ + 4;
    longest_enable_wait = std::max(longest_enable_wait, access_cycles_);
    if (beside_switch_) longest_enable_wait_switch = std::max(longest_enable_wait_switch, access_cycles_);
    if (current_.exact_wait) {
      checks.check(access_cycles_ >= 2 && access_cycles_ <= limit,
                   "APB write 0x%04x setting ENABLE%s: PREADY in access cycle %u, expected 2 to %u",
                   current_.address, beside_switch_ ? " beside a switch" : "", access_cycles_, limit);
    }
  } else if (current_.exact_wait) {
    checks.check(access_cycles_ == 2, "APB %s 0x%04x: PREADY in access cycle %u, expected 2", kind,
                 current_.address, access_cycles_);
  }
  if (current_.write && !pins.pslverr && current_.address >= swl::reg::kTenantBase &&
      current_.address < swl::reg::kTenantBase + swl::reg::kTenantStride * tenants_ &&
      (current_.address - swl::reg::kTenantBase) % swl::reg::kTenantStride == swl::reg::kTenantCtrl) {
    enabled_[(current_.address - swl::reg::kTenantBase) / swl::reg::kTenantStride] = current_.data & 1;
  }
  if (current_.expect_error) {
    checks.check(pins.pslverr == *current_.expect_error,
                 "APB %s 0x%04x data 0x%08x strb %x (%s): PSLVERR %d, expected %d", kind,
                 current_.address, current_.data, current_.strb, current_.what.c_str(),
                 pins.pslverr, *current_.expect_error);
  }
  if (!current_.write && current_.expect_data) {
    checks.check(pins.prdata == *current_.expect_data, "APB read 0x%04x (%s): 0x%08x, expected 0x%08x",
                 current_.address, current_.what.c_str(), pins.prdata, *current_.expect_data);
  }
  phase_ = Phase::Idle;
  completed_++;
  env_.progress();
  if (current_.done) current_.done(pins.pslverr, pins.prdata);
}

void ApbDriver::reset() {
  queue_.clear();
  phase_ = Phase::Idle;
  enabled_.assign(tenants_, false);
}

bool ApbDriver::enabling(const ApbOp& op) const {
  if (!op.write || !(op.data & 1) || op.address < swl::reg::kTenantBase) return false;
  const unsigned offset = op.address - swl::reg::kTenantBase;
  const unsigned tenant = offset / swl::reg::kTenantStride;
  return tenant < tenants_ && offset % swl::reg::kTenantStride == swl::reg::kTenantCtrl && !enabled_[tenant];
}

// Lookup windows

void LookupWindows::accepted(unsigned tenant) {
  if (tenant >= open_.size()) return;
  open_[tenant].push_back(-1);
  unknown_++;
  if (updates_[tenant]) make_readless(open_[tenant].back());
}

void LookupWindows::predicted(unsigned tenant, size_t reads) {
  if (tenant >= open_.size() || open_[tenant].empty() || open_[tenant].back() >= 0) return;
  open_[tenant].back() = static_cast<int>(reads);
  unknown_--;
  if (reads == 0) readless_++;
}

void LookupWindows::make_readless(int& window) {
  if (window == 0) return;
  if (window < 0) unknown_--;
  window = 0;
  readless_++;
}

void LookupWindows::update_accepted(unsigned tenant) {
  if (tenant >= open_.size()) return;
  updates_[tenant]++;
  for (int& window : open_[tenant]) make_readless(window);
}

void LookupWindows::update_responded(unsigned tenant) {
  if (tenant < open_.size() && updates_[tenant]) updates_[tenant]--;
}

void LookupWindows::result_valid(unsigned tenant, uint64_t cycle) {
  if (tenant >= open_.size() || open_[tenant].empty()) return;
  int reads = open_[tenant].front();
  open_[tenant].pop_front();
  if (reads < 0) {
    unknown_--;
    unknown_closed_ = cycle;
  } else if (reads == 0) {
    readless_--;
    readless_closed_ = cycle;
  }
}

void LookupWindows::clear() {
  for (auto& windows : open_) windows.clear();
  std::fill(updates_.begin(), updates_.end(), 0u);
  readless_ = 0;
  unknown_ = 0;
  readless_closed_ = ~uint64_t{0};
  unknown_closed_ = ~uint64_t{0};
}

// Lookup requests

void LookupDriver::drive(Pins& pins) {
  if (!offering_ && !queue_.empty() && !(gap > 0 && env_.uniform() < gap)) {
    size_t pick = queue_.size();
    if (!respect_space) {
      pick = 0;
    } else {
      for (size_t i = 0; i < queue_.size(); i++) {
        unsigned tenant = queue_[i].tenant;
        if (tenant >= tenants_ || ((space_ >> tenant) & 1)) {
          pick = i;
          break;
        }
      }
    }
    if (pick < queue_.size()) {
      current_ = queue_[pick];
      queue_.erase(queue_.begin() + static_cast<long>(pick));
      offering_ = true;
    }
  }
  pins.lookup_valid = offering_;
  if (offering_) swl::pack_request(current_, pins.lookup_data.data());
}

void LookupDriver::sample(const Pins& pins) {
  space_ = pins.ingress_space;
  if (!offering_) return;
  Checks& checks = env_.checks();
  if (!ports_open(env_)) {
    if (pins.lookup_ready) checks.fail("lookup TREADY high during reset");
    return;
  }
  unsigned tenant = current_.tenant;
  if (tenant < tenants_ && ((pins.ingress_space >> tenant) & 1) && !pins.lookup_ready &&
      ports_open(env_)) {
    checks.fail("lookup TREADY low for tenant %u while its ingress_space bit is high", tenant);
  }
  if (pins.lookup_ready) {
    accepted++;
    offering_ = false;
    env_.progress();
    if (windows) windows->accepted(current_.tenant);
    if (on_accept) on_accept(current_, env_.cycle());
  }
}

void LookupDriver::reset() {
  queue_.clear();
  offering_ = false;
  if (windows) windows->clear();
}

// Credits

void CreditDriver::grant(unsigned tenant, unsigned count) {
  while (count > 0) {
    unsigned part = std::min(count, 255u);
    push(tenant, part);
    count -= part;
  }
}

void CreditDriver::drive(Pins& pins) {
  if (!offering_ && !queue_.empty()) {
    current_ = queue_.front();
    queue_.pop_front();
    offering_ = true;
  }
  pins.credit_valid = offering_;
  if (offering_) {
    pins.credit_tenant = current_.tenant;
    pins.credit_count = current_.count;
  }
}

void CreditDriver::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  bool open = ports_open(env_);
  if (pins.credit_ready ? !open : ports_open(env_)) {
    checks.fail("credit_ready is %d %llu edges after reset", pins.credit_ready,
                static_cast<unsigned long long>(env_.edges_since_reset()));
  }
  if (!offering_ || !pins.credit_ready || !open) return;
  if (transfers == 0) first_transfer_edge = env_.edges_since_reset();
  transfers++;
  offering_ = false;
  env_.progress();
  checks.pass();
  if (current_.tenant >= tenants_) return;
  uint32_t sum = counters_[current_.tenant] + current_.count;
  if (sum > 65535) {
    sum = 65535;
    overflowed = true;
  }
  counters_[current_.tenant] = sum;
}

void CreditDriver::reset() {
  queue_.clear();
  offering_ = false;
  std::fill(counters_.begin(), counters_.end(), 0);
  transfers = 0;
  overflowed = false;
}

// Results

void ResultMonitor::drive(Pins& pins) {
  pins.result_ready = !hold_low && (ready_rate >= 1.0 || env_.uniform() < ready_rate);
}

void ResultMonitor::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  if (was_valid_ && !was_taken_ && !env_.in_reset()) {
    if (!pins.result_valid) {
      checks.fail("result TVALID dropped before TREADY");
    } else if (pins.result_data != last_word_) {
      checks.fail("result TDATA changed before TREADY: 0x%016llx to 0x%016llx",
                  static_cast<unsigned long long>(last_word_),
                  static_cast<unsigned long long>(pins.result_data));
    }
  }
  bool valid = pins.result_valid && ports_open(env_);
  if (valid) {
    unsigned tenant = (pins.result_data >> 16) & 0xF;
    if (!was_valid_ || was_taken_) {
      first_valid_cycle = env_.cycle();
      if (windows) windows->result_valid(tenant, env_.cycle());
      if (tenant >= tenants_) {
        checks.fail("result of tenant %u, above the build's tenants", tenant);
      } else if (credits_.counter(tenant) == 0) {
        checks.fail("result of tenant %u offered without a credit", tenant);
      }
    }
    if (pins.result_ready) {
      received++;
      env_.progress();
      if (tenant < tenants_ && credits_.counter(tenant) > 0) credits_.take(tenant);
      if (on_result) on_result(pins.result_data, env_.cycle());
    }
  }
  was_valid_ = valid;
  was_taken_ = valid && pins.result_ready;
  last_word_ = pins.result_data;
}

void ResultMonitor::reset() {
  was_valid_ = false;
  was_taken_ = false;
}

// Memory

void AxiMemory::sample_halves() {
  uint64_t now = env_.cycle();
  for (Read& read : reads_) {
    for (unsigned half = 0; half < 2; half++) {
      if (read.sampled[half] || now < read.sample_at[half]) continue;
      swl::Bucket bucket = image_ ? image_->read(read.address) : swl::Bucket{};
      std::copy(bucket.begin() + 32 * half, bucket.begin() + 32 * (half + 1),
                read.data.begin() + 32 * half);
      read.sampled[half] = true;
    }
  }
}

int AxiMemory::choose() {
  uint64_t now = env_.cycle();
  bool bursts_whole = !options.interleave || params_.beats_per_bucket == 1;
  std::vector<int> ready;
  for (size_t i = 0; i < reads_.size(); i++) {
    const Read& read = reads_[i];
    if (read.due > now || !read.sampled[0] || !read.sampled[1]) continue;
    if (bursts_whole && read.next_beat > 0) return static_cast<int>(i);
    ready.push_back(static_cast<int>(i));
  }
  if (ready.empty()) return -1;
  if (options.reorder) return ready[env_.range(0, ready.size() - 1)];
  return *std::min_element(ready.begin(), ready.end(), [this](int a, int b) {
    return reads_[a].order < reads_[b].order;
  });
}

void AxiMemory::drive(Pins& pins) {
  sample_halves();
  arready_ = !hold_arready && (options.arready_rate >= 1.0 || env_.uniform() < options.arready_rate);
  pins.arready = arready_;

  if (presenting_ < 0 && !(options.rvalid_gap > 0 && env_.uniform() < options.rvalid_gap)) {
    presenting_ = choose();
  }
  pins.rvalid = presenting_ >= 0;
  if (presenting_ < 0) return;

  const Read& read = reads_[presenting_];
  unsigned beats = params_.beats_per_bucket;
  pins.rid = read.id;
  pins.rdata.fill(0);
  swl::bucket_beat_words(read.data, read.next_beat, beats, pins.rdata.data());
  pins.rresp = ((read.error_beats >> read.next_beat) & 1) ? 2 : 0;
  pins.rlast = read.next_beat == beats - 1;
}

void AxiMemory::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  uint64_t now = env_.cycle();
  bool open = ports_open(env_);

  if (ar_pending_ && open) {
    if (!pins.arvalid) {
      checks.fail("ARVALID dropped before ARREADY (ARID %u)", pending_id_);
    } else if (pins.arid != pending_id_ || pins.araddr != pending_address_) {
      checks.fail("AR changed before ARREADY: ARID %u addr 0x%010llx to ARID %u addr 0x%010llx",
                  pending_id_, static_cast<unsigned long long>(pending_address_), pins.arid,
                  static_cast<unsigned long long>(pins.araddr));
    }
  }
  if (pins.arvalid && !ar_pending_) first_arvalid_cycle = now;

  if (pins.arvalid && arready_ && open) {
    ar_pending_ = false;
    unsigned beats = params_.beats_per_bucket;
    unsigned size = params_.data_width == 512 ? 6 : 5;
    bool format = pins.arlen == beats - 1 && pins.arsize == size && pins.arburst == 1 &&
                  pins.arcache == 3 && pins.arprot == 0;
    checks.check(format, "AR attributes: ARLEN %u ARSIZE %u ARBURST %u ARCACHE %u ARPROT %u",
                 pins.arlen, pins.arsize, pins.arburst, pins.arcache, pins.arprot);
    checks.check((pins.araddr & 63) == 0, "ARADDR 0x%010llx not 64-byte aligned",
                 static_cast<unsigned long long>(pins.araddr));
    bool busy = std::any_of(reads_.begin(), reads_.end(),
                            [&](const Read& read) { return read.id == pins.arid; });
    checks.check(!busy && pins.arid < params_.reads, "ARID %u reused while its read is outstanding",
                 pins.arid);

    Read read{};
    read.id = pins.arid;
    read.address = pins.araddr & ~uint64_t{63};
    auto fixed = latency_override.find(read.address);
    uint64_t latency = fixed != latency_override.end()
                           ? fixed->second
                           : env_.range(options.latency_min, options.latency_max);
    read.due = now + 1 + latency;
    // Each 32-byte half is copied from the image at its own time before the
    // data is due, as a memory that is atomic only per 32 bytes may do.
    for (unsigned half = 0; half < 2; half++) read.sample_at[half] = env_.range(now + 1, read.due);
    if (read.due > now + 1 && read.sample_at[0] == read.sample_at[1]) {
      read.sample_at[1] = read.sample_at[0] == read.due ? read.due - 1 : read.sample_at[0] + 1;
    }
    if (plan_halves) plan_halves(read.address, now, read.due, read.sample_at);
    read.sampled = {false, false};
    read.error_beats = image_ ? image_->error_beats(read.address) & ((1u << beats) - 1) : 0;
    read.next_beat = 0;
    read.order = order_++;
    reads_.push_back(read);
    peak_outstanding = std::max(peak_outstanding, reads_.size());
    ar_count++;

    // Beats asked for over the last span of cycles
    unsigned asked = pins.arlen + 1;
    ar_beats += asked;
    span_ars_.emplace_back(now, asked);
    span_beats_ += asked;
    while (span_ars_.front().first + span <= now) {
      span_beats_ -= span_ars_.front().second;
      span_ars_.pop_front();
    }
    if (span_beats_ > span_peak) {
      span_peak = span_beats_;
      span_peak_end = now;
    }

    env_.progress();
    if (on_ar) on_ar({now, read.id, read.address, read.due - now, asked});
  } else {
    ar_pending_ = pins.arvalid && open;
    pending_id_ = pins.arid;
    pending_address_ = pins.araddr;
  }

  // A beat kept through RREADY low must not change
  if (held_ && open) {
    bool same = pins.rvalid && pins.rid == held_->id && pins.rdata == held_->data && pins.rresp == held_->resp &&
                pins.rlast == held_->last;
    checks.check(same, "R beat of RID %u changed while RREADY was low: RVALID %d RID %u RLAST %d RRESP %u%s",
                 held_->id, pins.rvalid, pins.rid, pins.rlast, pins.rresp,
                 pins.rdata == held_->data ? "" : ", RDATA changed");
  }
  held_.reset();
  if (presenting_ >= 0 && !pins.rready && open) {
    r_stall_cycles++;
    r_stalls.push_back(now);
    held_ = Beat{pins.rid, pins.rdata, pins.rresp, pins.rlast};
    if (on_stall) on_stall(reads_[presenting_].id, reads_[presenting_].address, now);
  }

  // RREADY low only beside a lookup without a read, and never often
  if (open && !pins.rready) {
    rready_low_cycles++;
    rready_lows_.push_back(now);
    if (rready_lows_.size() > kRreadyLowHistory) rready_lows_.pop_front();
    for (size_t i = 0; i < rready_lows_.size(); i++) {
      uint64_t span = now - rready_lows_[i] + 1;
      uint64_t count = rready_lows_.size() - i;
      uint64_t limit = kRreadyLowBurst + (span + kRreadyLowRefill - 1) / kRreadyLowRefill;
      if (count > limit) {
        checks.fail("RREADY low in %llu of the %llu cycles %llu to %llu, limit %llu",
                    static_cast<unsigned long long>(count), static_cast<unsigned long long>(span),
                    static_cast<unsigned long long>(rready_lows_[i]), static_cast<unsigned long long>(now),
                    static_cast<unsigned long long>(limit));
        break;
      }
    }
    bool readless = windows && windows->readless_open(now);
    bool unknown = windows && windows->unknown_open(now);
    if (!readless && unknown) {
      rready_low_unchecked++;
      checks.fail("RREADY low in cycle %llu (%llu edges after reset) with only lookups of unknown reads between "
                  "their request handshake and their result TVALID, so the rule could not be checked",
                  static_cast<unsigned long long>(now), static_cast<unsigned long long>(env_.edges_since_reset()));
    } else if (!readless) {
      checks.fail("RREADY low in cycle %llu (%llu edges after reset) with no lookup predicted to need no read "
                  "between its request handshake and its result TVALID",
                  static_cast<unsigned long long>(now), static_cast<unsigned long long>(env_.edges_since_reset()));
    }
  }
  if (presenting_ >= 0 && pins.rready && open) {
    Read& read = reads_[presenting_];
    bool last = read.next_beat == params_.beats_per_bucket - 1;
    env_.progress();
    if (on_beat) on_beat(read.id, read.address, last, now);
    read.next_beat++;
    if (last) reads_.erase(reads_.begin() + presenting_);
    presenting_ = -1;
  }
}

size_t AxiMemory::waiting() const {
  uint64_t now = env_.cycle();
  return static_cast<size_t>(
      std::count_if(reads_.begin(), reads_.end(), [now](const Read& read) { return read.due <= now; }));
}

void AxiMemory::clear_statistics() {
  ar_beats = 0;
  r_stall_cycles = 0;
  r_stalls.clear();
  span_ars_.clear();
  span_beats_ = 0;
  span_peak = 0;
  span_peak_end = 0;
}

void AxiMemory::reset() {
  reads_.clear();
  presenting_ = -1;
  held_.reset();
  rready_lows_.clear();
  ar_pending_ = false;
  span_ars_.clear();
  span_beats_ = 0;
}

// Idle ports and reset behaviour

void PortMonitor::drive(Pins& pins) {
  if (update_agents) return;
  pins.update_valid = false;
  pins.update_rsp_ready = true;
  pins.awready = true;
  pins.wready = true;
  pins.bvalid = false;
}

void PortMonitor::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  if (!ports_open(env_)) {
    bool quiet = !pins.lookup_ready && !pins.credit_ready && !pins.update_ready && !pins.pready &&
                 !pins.rready && !(pins.bready && check_bready) && !pins.result_valid && !pins.update_rsp_valid &&
                 !pins.arvalid && !pins.awvalid && !pins.wvalid;
    checks.check(quiet,
                 "port active during reset (%llu edges after release): lookup_ready %d credit_ready "
                 "%d update_ready %d pready %d rready %d bready %d result_valid %d update_rsp_valid "
                 "%d arvalid %d awvalid %d wvalid %d",
                 static_cast<unsigned long long>(env_.edges_since_reset()), pins.lookup_ready,
                 pins.credit_ready, pins.update_ready, pins.pready, pins.rready, pins.bready,
                 pins.result_valid, pins.update_rsp_valid, pins.arvalid, pins.awvalid, pins.wvalid);
    return;
  }
  // Without update commands the engine may stand ready but never answers or writes
  if (!update_agents && (pins.update_rsp_valid || pins.awvalid || pins.wvalid)) {
    checks.fail("update response or write channel active without commands: update_rsp_valid %d "
                "awvalid %d wvalid %d",
                pins.update_rsp_valid, pins.awvalid, pins.wvalid);
  }
}

// Update commands

void UpdateDriver::drive(Pins& pins) {
  if (!offering_ && !queue_.empty() && !(gap > 0 && env_.uniform() < gap)) {
    current_ = queue_.front();
    queue_.pop_front();
    offering_ = true;
  }
  pins.update_valid = offering_;
  if (offering_) swl::pack_update(current_, pins.update_data.data());
}

void UpdateDriver::sample(const Pins& pins) {
  if (!offering_) return;
  if (!ports_open(env_)) {
    if (pins.update_ready) env_.checks().fail("update TREADY high during reset");
    return;
  }
  if (pins.update_ready) {
    accepted++;
    offering_ = false;
    env_.progress();
    if (on_accept) on_accept(current_, env_.cycle());
  }
}

void UpdateDriver::reset() {
  queue_.clear();
  offering_ = false;
}

// Update responses

void UpdateResponseMonitor::drive(Pins& pins) {
  pins.update_rsp_ready = !hold_low && (ready_rate >= 1.0 || env_.uniform() < ready_rate);
}

void UpdateResponseMonitor::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  if (was_valid_ && !was_taken_ && !env_.in_reset()) {
    if (!pins.update_rsp_valid) {
      checks.fail("update response TVALID dropped before TREADY");
    } else if (pins.update_rsp != last_word_) {
      checks.fail("update response TDATA changed before TREADY: 0x%08x to 0x%08x", last_word_,
                  pins.update_rsp);
    }
  }
  bool valid = pins.update_rsp_valid && ports_open(env_);
  if (valid && pins.update_rsp_ready) {
    received++;
    env_.progress();
    if (on_response) on_response(pins.update_rsp, env_.cycle());
  }
  was_valid_ = valid;
  was_taken_ = valid && pins.update_rsp_ready;
  last_word_ = pins.update_rsp;
}

void UpdateResponseMonitor::reset() {
  was_valid_ = false;
  was_taken_ = false;
}

// Update progress

void UpdateWatchdog::sample(const Pins&) {
  const uint64_t now = env_.cycle();
  const uint64_t accepted = driver_.accepted - accepted_;
  const uint64_t answered = responses_.received - received_;
  accepted_ = driver_.accepted;
  received_ = responses_.received;

  const bool first = outstanding_ == 0 && accepted > 0;
  if (answered > 0 && outstanding_ > 0) {
    longest_wait = std::max(longest_wait, now - since_);
  }
  outstanding_ = outstanding_ + accepted - std::min(answered, outstanding_ + accepted);
  if (outstanding_ == 0 || answered > 0 || first) {
    since_ = now;
    return;
  }
  if (held && held()) {
    since_ = now;
    return;
  }
  if (now - since_ >= limit && !fired_) {
    fired_ = true;
    env_.checks().fail("update watchdog: %llu commands outstanding and no response for %llu cycles",
                       static_cast<unsigned long long>(outstanding_), static_cast<unsigned long long>(limit));
    env_.hung = true;
  }
}

void UpdateWatchdog::reset() {
  accepted_ = driver_.accepted;
  received_ = responses_.received;
  outstanding_ = 0;
}

// Memory writes

void AxiWriteMemory::take_beat(Write& write, const Beat& beat) {
  Checks& checks = env_.checks();
  unsigned beats = params_.beats_per_bucket;
  unsigned beat_bytes = swl::kBucketBytes / beats;
  if (write.beats >= beats) {
    checks.fail("W beat beyond AWLEN of the write to 0x%010llx",
                static_cast<unsigned long long>(write.record.address));
    return;
  }
  unsigned base = write.beats * beat_bytes;
  for (unsigned n = 0; n < beat_bytes; n++) {
    if (!((beat.strobe >> n) & 1)) continue;
    write.record.data[base + n] = static_cast<uint8_t>(beat.data[n / 4] >> (8 * (n % 4)));
    write.record.strobe |= uint64_t{1} << (base + n);
  }
  write.beats++;
  bool last = write.beats == beats;
  checks.check(beat.last == last, "WLAST %d on beat %u of %u (write to 0x%010llx)", beat.last,
               write.beats, beats, static_cast<unsigned long long>(write.record.address));
  if (!last) return;

  uint64_t now = env_.cycle();
  write.data_done = true;
  write.record.cycle = now;
  write.record.number = writes++;
  write.record.error = fail && fail(write.record);
  if (write.record.error) errors++;
  write.due = now + env_.range(options.latency_min, options.latency_max);
  for (unsigned half = 0; half < 2; half++) write.visible_at[half] = env_.range(now, write.due);
  if (on_write) on_write(write.record);
}

void AxiWriteMemory::publish_halves() {
  uint64_t now = env_.cycle();
  for (Write& write : writes_) {
    if (!write.data_done) continue;
    for (unsigned half = 0; half < 2; half++) {
      if (write.visible[half] || now < write.visible_at[half]) continue;
      write.visible[half] = true;
      if (write.record.error || !image_) continue;
      swl::Bucket& bucket = image_->at(write.record.address);
      for (unsigned n = 32 * half; n < 32 * (half + 1); n++) {
        if ((write.record.strobe >> n) & 1) bucket[n] = write.record.data[n];
      }
    }
  }
}

// Oldest complete write of a random AWID; writes of one AWID answer in order
int AxiWriteMemory::choose_response() {
  uint64_t now = env_.cycle();
  std::vector<int> ready;
  std::vector<unsigned> ids_seen;
  for (size_t i = 0; i < writes_.size(); i++) {
    const Write& write = writes_[i];
    if (!write.address_seen) break;
    bool first_of_id = std::find(ids_seen.begin(), ids_seen.end(), write.record.id) == ids_seen.end();
    ids_seen.push_back(write.record.id);
    if (!first_of_id || !write.data_done || write.due > now || !write.visible[0] || !write.visible[1]) continue;
    ready.push_back(static_cast<int>(i));
    if (!options.reorder) break;
  }
  if (ready.empty()) return -1;
  return ready[env_.range(0, ready.size() - 1)];
}

void AxiWriteMemory::drive(Pins& pins) {
  publish_halves();
  awready_ = !hold_awready && (options.awready_rate >= 1.0 || env_.uniform() < options.awready_rate);
  wready_ = !hold_wready && (options.wready_rate >= 1.0 || env_.uniform() < options.wready_rate);
  pins.awready = awready_;
  pins.wready = wready_;
  if (responding_ < 0 && !hold_bvalid && !(options.bvalid_gap > 0 && env_.uniform() < options.bvalid_gap)) {
    responding_ = choose_response();
  }
  pins.bvalid = responding_ >= 0;
  if (responding_ >= 0) {
    pins.bid = writes_[responding_].record.id;
    pins.bresp = writes_[responding_].record.error ? 2 : 0;
  }
}

void AxiWriteMemory::sample(const Pins& pins) {
  Checks& checks = env_.checks();
  bool open = ports_open(env_);
  if (!open) return;
  unsigned beats = params_.beats_per_bucket;
  unsigned beat_bytes = swl::kBucketBytes / beats;
  unsigned words = beat_bytes / 4;

  // Stability while waiting for ready
  if (aw_pending_ && (!pins.awvalid || pins.awid != pending_awid_ || pins.awaddr != pending_awaddr_)) {
    checks.fail("AW changed before AWREADY: AWID %u addr 0x%010llx", pending_awid_,
                static_cast<unsigned long long>(pending_awaddr_));
  }
  if (w_pending_) {
    bool same = pins.wvalid && pins.wstrb == pending_wstrb_ &&
                std::equal(pending_wdata_.begin(), pending_wdata_.begin() + words, pins.wdata.begin());
    if (!same) checks.fail("W changed before WREADY");
  }

  // AW
  if (pins.awvalid && awready_) {
    aw_pending_ = false;
    unsigned size = params_.data_width == 512 ? 6 : 5;
    checks.check(pins.awlen == beats - 1 && pins.awsize == size && pins.awburst == 1 && pins.awcache == 3 &&
                     pins.awprot == 0,
                 "AW attributes: AWLEN %u AWSIZE %u AWBURST %u AWCACHE %u AWPROT %u", pins.awlen, pins.awsize,
                 pins.awburst, pins.awcache, pins.awprot);
    bool busy = std::any_of(writes_.begin(), writes_.end(),
                            [&](const Write& write) { return write.record.id == pins.awid; });
    checks.check(!busy, "AWID %u reused while its write is outstanding", pins.awid);
    checks.check((pins.awaddr & 63) == 0, "AWADDR 0x%010llx not 64-byte aligned",
                 static_cast<unsigned long long>(pins.awaddr));
    Write write;
    write.address_seen = true;
    write.record.id = pins.awid;
    write.record.address = pins.awaddr & ~uint64_t{63};
    writes_.push_back(write);
    while (!early_beats_.empty() && !writes_.back().data_done) {
      take_beat(writes_.back(), early_beats_.front());
      early_beats_.pop_front();
    }
    env_.progress();
  } else {
    aw_pending_ = pins.awvalid;
    pending_awid_ = pins.awid;
    pending_awaddr_ = pins.awaddr;
  }

  // W, in AW order
  if (pins.wvalid && wready_) {
    w_pending_ = false;
    Beat beat{pins.wdata, pins.wstrb & (beats == 1 ? ~uint64_t{0} : 0xFFFFFFFFull), pins.wlast};
    Write* target = nullptr;
    for (Write& write : writes_) {
      if (!write.data_done) {
        target = &write;
        break;
      }
    }
    if (target && early_beats_.empty()) {
      take_beat(*target, beat);
    } else {
      early_beats_.push_back(beat);
      checks.check(early_beats_.size() <= 64, "more than 64 W beats ahead of their AW");
    }
    env_.progress();
  } else {
    w_pending_ = pins.wvalid;
    pending_wdata_ = pins.wdata;
    pending_wstrb_ = pins.wstrb;
  }

  // B
  if (!pins.bready) checks.fail("BREADY low %llu edges after reset", static_cast<unsigned long long>(env_.edges_since_reset()));
  if (responding_ >= 0 && pins.bready) {
    WriteRecord record = writes_[responding_].record;
    writes_.erase(writes_.begin() + responding_);
    responding_ = -1;
    env_.progress();
    if (on_response) on_response(record);
  }
}

void AxiWriteMemory::reset() {
  writes_.clear();
  early_beats_.clear();
  responding_ = -1;
  aw_pending_ = false;
  w_pending_ = false;
}
