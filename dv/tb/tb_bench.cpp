#include "tb_bench.h"

#include <algorithm>
#include <cstdio>

Bench::Bench(Dut& dut, Checks& checks_in, swl::Build build_in, uint64_t seed)
    : build(build_in),
      params(swl::params(build_in)),
      checks(checks_in),
      env(dut, checks_in, seed),
      credits(env, params.tenants),
      results(env, credits, params.tenants),
      lookups(env, params.tenants),
      apb(env, params.tenants),
      memory(env, params),
      ports(env),
      windows(params.tenants),
      config(build_in),
      reads_seen(params.tenants, 0) {
  // Results sample before credits, so the credit check sees the count
  // from before this cycle's transfer
  env.add(&results);
  env.add(&credits);
  env.add(&lookups);
  env.add(&apb);
  env.add(&memory);
  env.add(&ports);
  lookups.windows = &windows;
  results.windows = &windows;
  memory.windows = &windows;

  scoreboard.reset(new swl::Scoreboard(params.tenants));
  tables.reset(new swl::TableBuilder(config));

  lookups.on_accept = [this](const swl::LookupRequest& request, uint64_t cycle) {
    LookupRecord record;
    record.request = request;
    record.prediction = swl::predict(config, tables->filters(), tables->memory(), request);
    record.accept_cycle = cycle;
    scoreboard->expect(record.prediction);
    if (!record.prediction.dropped) windows.predicted(request.tenant, record.prediction.reads.size());
    expected_errors |= record.prediction.err_causes;
    for (const swl::BucketRead& read : record.prediction.reads) read_balance[read.address]++;
    if (keep_records) accepted.push_back(record);
    history.push_back(request);
    if (history.size() > 4096) history.pop_front();
  };
  results.on_result = [this](uint64_t word, uint64_t) {
    std::string message = scoreboard->check(word);
    checks.check(message.empty(), "%s", message.c_str());
  };
  memory.on_ar = [this](const ArRecord& record) {
    int tenant = tenant_of(record.address);
    if (tenant < 0) {
      checks.fail("read of 0x%010llx outside every tenant window",
                  static_cast<unsigned long long>(record.address));
    } else {
      reads_seen[tenant]++;
    }
    if (--read_balance[record.address] < 0 && tenant >= 0) explain_read(record, tenant);
    if (capture) captured.push_back(record);
  };
}

// A read that no prediction asked for: find recent lookups of the tenant
// whose key maps to that bucket at any active length, to replay them alone
void Bench::explain_read(const ArRecord& read, unsigned tenant) {
  checks.note("read of 0x%010llx (ARID %u) at cycle %llu was not predicted",
              static_cast<unsigned long long>(read.address), read.id,
              static_cast<unsigned long long>(read.cycle));
  const swl::TenantConfig& tc = config.tenant[tenant];
  for (const swl::LookupRequest& request : history) {
    if (request.tenant != tenant) continue;
    const swl::FamilyConfig& fc = tc.bank[tc.active_bank].family[request.family & 1];
    for (unsigned slot = 0; slot < params.banks; slot++) {
      if (fc.lengths[slot] == swl::kLenUnused) continue;
      uint64_t hash = swl::lpm_hash(config.matrix, request.key, fc.lengths[slot], request.family & 1, fc.salt);
      if (swl::bucket_address(hash, fc) != read.address) continue;
      checks.note("  bucket of tag %u (key %s) at slot %u, /%u", request.tag,
                  swl::to_string(request.key, request.family & 1).c_str(), slot, fc.lengths[slot]);
      if (suspects.size() < 4) suspects.push_back(request);
    }
  }
}

void Bench::reset(unsigned cycles) {
  env.reset(cycles);
  scoreboard.reset(new swl::Scoreboard(params.tenants));
  std::fill(reads_seen.begin(), reads_seen.end(), 0);
  read_balance.clear();
  history.clear();
  suspects.clear();
  expected_errors = 0;
  accepted.clear();
  captured.clear();
}

void Bench::use_config(const swl::Config& new_config) {
  config = new_config;
  tables.reset(new swl::TableBuilder(config));
  memory.attach(&tables->memory());
}

bool Bench::program(bool every_filter_word) {
  swl::Config target = config;
  for (const swl::ApbWrite& write : swl::program_writes(target)) {
    ApbOp op;
    op.write = true;
    op.address = write.address;
    op.data = write.data;
    op.expect_error = false;
    op.what = "programming";
    apb.push(op);
  }
  bool done = apb_wait();
  load_filters(every_filter_word);
  return done;
}

void Bench::load_filters(bool every_word) {
  const swl::FilterArrays& filters = tables->filters();
  std::set<std::pair<unsigned, unsigned>> words;
  for (const auto& entry : filters.nonzero_words()) words.insert(entry);
  if (every_word) {
    for (unsigned bank = 0; bank < filters.banks(); bank++) {
      for (unsigned word = 0; word < filters.words(); word++) {
        env.dut().load_filter(bank, word, filters.word(bank, word));
      }
    }
  } else {
    for (const auto& [bank, word] : loaded_words) {
      if (!words.count({bank, word})) env.dut().load_filter(bank, word, 0);
    }
    for (const auto& [bank, word] : words) env.dut().load_filter(bank, word, filters.word(bank, word));
  }
  loaded_words = words;
}

bool Bench::apb_wait() {
  return env.wait_until([this] { return apb.idle(); }, 200000, "APB accesses");
}

bool Bench::write(uint16_t address, uint32_t data, bool expect_error, const std::string& what,
                  unsigned strb) {
  ApbOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strb = strb;
  op.expect_error = expect_error;
  op.what = what;
  bool error = false;
  op.done = [&error](bool slverr, uint32_t) { error = slverr; };
  apb.push(op);
  apb_wait();
  return error;
}

uint32_t Bench::read(uint16_t address, std::optional<uint32_t> expect,
                     std::optional<bool> expect_error, const std::string& what) {
  ApbOp op;
  op.write = false;
  op.address = address;
  op.expect_data = expect;
  op.expect_error = expect_error;
  op.what = what;
  uint32_t value = 0;
  op.done = [&value](bool, uint32_t data) { value = data; };
  apb.push(op);
  apb_wait();
  return value;
}

bool Bench::quiet(unsigned cycles, uint64_t limit) {
  uint64_t start = env.cycle();
  uint64_t quiet_since = env.cycle();
  env.progress();
  while (env.cycle() - quiet_since < cycles) {
    if (env.hung) return false;
    if (!memory.idle() || env.pins().arvalid || !lookups.idle() || !apb.idle()) {
      quiet_since = env.cycle();
    }
    if (env.cycle() - start > limit) {
      checks.fail("block never went quiet");
      env.hung = true;
      return false;
    }
    env.step();
  }
  return true;
}

bool Bench::drain(uint64_t limit) {
  bool done = env.wait_until(
      [this] { return lookups.idle() && scoreboard->pending() == 0 && memory.idle(); }, limit,
      "outstanding results");
  if (!done) {
    for (unsigned t = 0; t < params.tenants; t++) {
      if (scoreboard->pending(t)) {
        checks.note("tenant %u: %zu results missing, %u credits, %llu of %llu reads made", t,
                    scoreboard->pending(t), credits.counter(t),
                    static_cast<unsigned long long>(reads_seen[t]),
                    static_cast<unsigned long long>(scoreboard->expected_reads(t)));
      }
    }
    checks.note("%zu reads outstanding at the memory", memory.outstanding());
    return false;
  }
  return quiet();
}

std::optional<LookupRecord> Bench::serial(const swl::LookupRequest& request, bool check_reads) {
  keep_records = true;
  accepted.clear();
  captured.clear();
  capture = true;
  send(request);
  bool done = drain(100000);
  capture = false;
  keep_records = false;
  if (!done || accepted.size() != 1) return std::nullopt;
  LookupRecord record = accepted.front();
  if (check_reads) {
    std::vector<uint64_t> want;
    std::vector<uint64_t> got;
    for (const swl::BucketRead& r : record.prediction.reads) want.push_back(r.address);
    for (const ArRecord& r : captured) got.push_back(r.address);
    std::sort(want.begin(), want.end());
    std::sort(got.begin(), got.end());
    if (!checks.check(want == got, "key %s tenant %u: %zu reads, expected %zu (%s)",
                      swl::to_string(request.key, request.family).c_str(), request.tenant,
                      got.size(), want.size(), swl::to_string(record.prediction.result).c_str())) {
      for (uint64_t a : want) checks.note("  expected read 0x%010llx", static_cast<unsigned long long>(a));
      for (uint64_t a : got) checks.note("  observed read 0x%010llx", static_cast<unsigned long long>(a));
      // Filter probes of every active length, to tell a filter difference
      // from a scheduling one
      const swl::TenantConfig& tc = config.tenant[request.tenant];
      const swl::FamilyConfig& fc = tc.bank[tc.active_bank].family[request.family & 1];
      for (unsigned slot = 0; slot < params.banks; slot++) {
        if (fc.lengths[slot] == swl::kLenUnused) continue;
        uint64_t hash = swl::lpm_hash(config.matrix, request.key, fc.lengths[slot], request.family & 1, fc.salt);
        swl::FilterProbe probe = swl::filter_probe(hash, fc);
        uint64_t word = tables->filters().word(slot, probe.word);
        checks.note("  slot %u /%u: word %u bits %u %u %u, %d of 3 set (word 0x%016llx), bucket 0x%010llx",
                    slot, fc.lengths[slot], probe.word, probe.bits[0], probe.bits[1], probe.bits[2],
                    __builtin_popcountll(word & probe.mask()), static_cast<unsigned long long>(word),
                    static_cast<unsigned long long>(swl::bucket_address(hash, fc)));
      }
    }
  }
  return record;
}

void Bench::check_read_totals() {
  bool match = true;
  for (unsigned t = 0; t < params.tenants; t++) {
    match &= checks.check(reads_seen[t] == scoreboard->expected_reads(t),
                          "tenant %u: %llu reads, expected %llu", t,
                          static_cast<unsigned long long>(reads_seen[t]),
                          static_cast<unsigned long long>(scoreboard->expected_reads(t)));
  }
  // Buckets read more or less often than predicted
  unsigned shown = 0;
  for (const auto& [address, balance] : read_balance) {
    if (balance == 0 || match || shown++ >= 8) continue;
    checks.note("bucket 0x%010llx read %lld times %s than predicted",
                static_cast<unsigned long long>(address),
                static_cast<long long>(balance < 0 ? -balance : balance), balance < 0 ? "more" : "less");
  }
  read_balance.clear();

  // Lookups that may have made the unexplained reads, replayed alone
  std::vector<swl::LookupRequest> replay;
  replay.swap(suspects);
  for (const swl::LookupRequest& request : replay) {
    uint64_t before = memory.ar_count;
    auto record = serial(request);
    checks.note("replayed tag %u alone: %llu reads, %zu predicted", request.tag,
                static_cast<unsigned long long>(memory.ar_count - before),
                record ? record->prediction.reads.size() : 0);
  }
}

uint64_t Bench::read_counter(unsigned tenant, swl::Stat stat, const std::string& what) {
  uint16_t address = swl::reg::stat(tenant, swl::stat_offset(stat));
  std::string name = what.empty() ? std::string(swl::to_string(stat)) : what;
  uint32_t low = read(address, {}, false, name + " LO");
  uint32_t high = read(static_cast<uint16_t>(address + 4), {}, false, name + " HI");
  checks.check(high <= 0xFFFF, "tenant %u %s: HI word 0x%08x has bits above 47 set", tenant, name.c_str(),
               high);
  return (static_cast<uint64_t>(high & 0xFFFF) << 32) | low;
}

void Bench::check_statistics() {
  for (unsigned t = 0; t < params.tenants; t++) {
    const swl::TenantStatistics& want = scoreboard->statistics(t);
    const std::pair<swl::Stat, uint64_t> counters[] = {{swl::Stat::Lookups, want.lookups},
                                                       {swl::Stat::Reads, want.reads},
                                                       {swl::Stat::FpReads, want.fp_reads}};
    for (const auto& [stat, expected] : counters) {
      uint64_t value = read_counter(t, stat);
      checks.check(value == expected, "tenant %u %s counter %llu, expected %llu", t, swl::to_string(stat),
                   static_cast<unsigned long long>(value), static_cast<unsigned long long>(expected));
    }
  }
}

void Bench::clear_statistics(unsigned tenant) {
  write(swl::reg::stat(tenant, swl::reg::kStatClear), 1, false, "statistics clear");
  scoreboard->clear_statistics(tenant);
}

void Bench::check_err_status(uint32_t irq_mask) {
  uint32_t expected = expected_errors;
  if (credits.overflowed) expected |= swl::kErrCreditOverflow;
  uint32_t value = read(swl::reg::kErrStatus, expected, false, "ERR_STATUS");
  checks.check(env.pins().irq == ((value & irq_mask) != 0), "irq_o %d with ERR_STATUS 0x%x, mask 0x%x",
               env.pins().irq, value, irq_mask);
  if (value) write(swl::reg::kErrStatus, value, false, "clear ERR_STATUS");
  read(swl::reg::kErrStatus, 0u, false, "ERR_STATUS after clear");
  expected_errors = 0;
  credits.overflowed = false;
}

int Bench::tenant_of(uint64_t address) const {
  for (unsigned t = 0; t < params.tenants; t++) {
    const swl::TenantConfig& tc = config.tenant[t];
    if (tc.window_log2 < 6 || tc.window_log2 > 40) continue;
    uint64_t size = uint64_t{1} << tc.window_log2;
    if (address >= tc.window_base && address - tc.window_base < size) return static_cast<int>(t);
  }
  return -1;
}

swl::LookupRequest Bench::request(unsigned tenant, unsigned family, const swl::Key& key) {
  swl::LookupRequest request;
  request.key = key;
  request.tenant = tenant;
  request.family = family;
  request.tag = next_tag++;
  return request;
}

double memory_bound(const Bench& b, double mean_reads) {
  double cap = 1.0 / b.params.beats_per_bucket;
  return mean_reads > 0 ? std::min(cap, cap / mean_reads) : cap;
}

BacklogSource::BacklogSource(Bench& bench, std::vector<uint32_t> weights_in, int idle)
    : b(bench), rng(bench.env.rng()()), weights(std::move(weights_in)) {
  const unsigned tenants = b.tenants();
  weights.resize(tenants, 1);
  backlogged.assign(tenants, true);
  if (idle >= 0) backlogged[idle] = false;
  queued_.assign(tenants, 0);
  accept_cycles_.resize(tenants);
}

BacklogSource::~BacklogSource() {
  b.env.tick = nullptr;
  if (!hooked_) return;
  b.keep_records = false;
  b.lookups.on_accept = saved_accept_;
  b.results.on_result = saved_result_;
  b.memory.on_ar = saved_ar_;
  b.memory.on_beat = saved_beat_;
  b.lookups.respect_space = false;
}

void BacklogSource::share_contexts(swl::Config& config) const {
  const unsigned tenants = b.tenants();
  uint64_t weight_sum = 0;
  for (unsigned t = 0; t < tenants; t++) weight_sum += std::max(weights[t], 1u);
  unsigned given = 0;
  for (unsigned t = 0; t < tenants; t++) {
    swl::TenantConfig& tc = config.tenant[t];
    tc.weight = weights[t];
    tc.guarantee = static_cast<uint32_t>(b.params.contexts * std::max(weights[t], 1u) / weight_sum);
    tc.shared_max = 0;
    given += tc.guarantee;
  }
  for (unsigned t = 0; given < b.params.contexts; t = (t + 1) % tenants, given++) config.tenant[t].guarantee++;
}

void BacklogSource::start_sources() {
  b.lookups.respect_space = true;
  b.lookups.gap = 0.0;
  b.results.ready_rate = 1.0;
  b.results.hold_low = false;
  for (unsigned t = 0; t < b.tenants(); t++) b.credits.grant(t, 4000);
  b.env.wait_until([this] { return b.credits.idle(); }, 10000, "credit transfers");

  hooked_ = true;
  b.keep_records = true;
  saved_accept_ = b.lookups.on_accept;
  saved_result_ = b.results.on_result;
  saved_ar_ = b.memory.on_ar;
  saved_beat_ = b.memory.on_beat;

  b.lookups.on_accept = [this](const swl::LookupRequest& request, uint64_t cycle) {
    saved_accept_(request, cycle);
    LookupRecord record = b.accepted.back();
    b.accepted.pop_back();
    unsigned t = request.tenant;
    if (backlogged[t] && queued_[t] > 0) queued_[t]--;
    if (!record.prediction.dropped) accept_cycles_[t].push_back(cycle);
    if (in_window(cycle)) count_lookup(t, record);
    if (on_accept) on_accept(record, cycle);
  };
  b.results.on_result = [this](uint64_t word, uint64_t cycle) {
    saved_result_(word, cycle);
    unsigned t = (word >> 16) & 0xF;
    if (t < b.tenants()) {
      std::optional<uint64_t> lookup_cycles;
      if (!accept_cycles_[t].empty()) {
        lookup_cycles = cycle - accept_cycles_[t].front();
        accept_cycles_[t].pop_front();
      }
      if (in_window(cycle)) count_result(t, lookup_cycles);
    }
    if (on_result) on_result(word, cycle);
  };
  b.memory.on_ar = [this](const ArRecord& record) {
    saved_ar_(record);
    int t = swl::tenant_of_address(b.config, record.address);
    count_read(record, t);
    if (on_ar) on_ar(record, t);
  };
  b.memory.on_beat = [this](unsigned id, uint64_t address, bool last, uint64_t cycle) {
    if (saved_beat_) saved_beat_(id, address, last, cycle);
    if (last) count_last_beat(id, cycle);
    if (on_beat) on_beat(id, last, cycle);
  };

  b.env.tick = [this] {
    for (unsigned t = 0; t < b.tenants(); t++) {
      while (backlogged[t] && queued_[t] < 2) {
        b.send(next_request(t));
        queued_[t]++;
      }
    }
    if (b.credits.idle()) {
      for (unsigned t = 0; t < b.tenants(); t++) {
        if (b.credits.counter(t) < 2000) b.credits.grant(t, 4000);
      }
    }
    sample();
    if (on_tick) on_tick();
  };
}

void BacklogSource::run(uint64_t warmup, uint64_t cycles) {
  window_start = b.env.cycle() + warmup;
  window_end = window_start + cycles;
  b.env.run(warmup + cycles);
}

double BacklogSource::weight_share(unsigned tenant) const {
  double sum = 0;
  for (unsigned t = 0; t < weights.size(); t++) {
    if (backlogged[t]) sum += std::max(weights[t], 1u);
  }
  return std::max(weights[tenant], 1u) / sum;
}
