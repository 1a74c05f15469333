// Register map, programming sequence and the register file model
#include "swl_model.h"

#include <algorithm>

namespace swl {

namespace reg {

uint16_t matrix_lo(unsigned row) { return static_cast<uint16_t>(kMatrixBase + 8 * row); }
uint16_t matrix_hi(unsigned row) { return static_cast<uint16_t>(kMatrixBase + 8 * row + 4); }

uint16_t tenant(unsigned tenant, uint16_t offset) {
  return static_cast<uint16_t>(kTenantBase + kTenantStride * tenant + offset);
}

uint16_t family(unsigned tenant, unsigned bank, unsigned family, uint16_t offset) {
  return static_cast<uint16_t>(kBankBase + kBankTenantStride * tenant + kBankStride * bank +
                               kFamilyStride * family + offset);
}

uint16_t budget(unsigned tenant, unsigned bank) {
  return static_cast<uint16_t>(kBankBase + kBankTenantStride * tenant + kBankStride * bank +
                               kBudget);
}

uint16_t stat(unsigned tenant, uint16_t offset) {
  return static_cast<uint16_t>(kStatsBase + kStatsStride * tenant + offset);
}

}  // namespace reg

uint16_t stat_offset(Stat stat) { return static_cast<uint16_t>(8 * static_cast<unsigned>(stat)); }

const char* to_string(Stat stat) {
  switch (stat) {
    case Stat::Lookups: return "lookups";
    case Stat::Reads: return "reads";
    case Stat::FpReads: return "false-positive reads";
    case Stat::AdmissionStalls: return "admission stall cycles";
    case Stat::CreditStalls: return "credit stall cycles";
  }
  return "?";
}

namespace {

enum class Kind {
  Unmapped,
  Id, Ctrl, Status, ErrStatus, IrqMask, ErrTenant, UpdateWeight, DrainBusy, SharedInUse, CheckStatus,
  MatrixLo, MatrixHi,
  TenantCtrl, Weight, Guarantee, SharedMax, WindowLo, WindowHi, WindowLog2, Charged, TenantStatus,
  Lengths, Region, TableLo, TableHi, TableLog2, SaltLo, SaltHi, Default, Budget,
  StatLo, StatHi, StatClear,
};

// Decoded register address
struct Decoded {
  Kind kind = Kind::Unmapped;
  unsigned index = 0;   // matrix row, LENGTHS word or statistics counter
  unsigned tenant = 0;
  unsigned bank = 0;
  unsigned family = 0;
};

Decoded decode(const BuildParams& p, uint16_t address) {
  Decoded d;
  if (address & 3) return d;

  // Global
  switch (address) {
    case reg::kId: d.kind = Kind::Id; return d;
    case reg::kCtrl: d.kind = Kind::Ctrl; return d;
    case reg::kStatus: d.kind = Kind::Status; return d;
    case reg::kErrStatus: d.kind = Kind::ErrStatus; return d;
    case reg::kIrqMask: d.kind = Kind::IrqMask; return d;
    case reg::kErrTenant: d.kind = Kind::ErrTenant; return d;
    case reg::kUpdateWeight: d.kind = Kind::UpdateWeight; return d;
    case reg::kDrainBusy: d.kind = Kind::DrainBusy; return d;
    case reg::kSharedInUse: d.kind = Kind::SharedInUse; return d;
    case reg::kCheckStatus: d.kind = Kind::CheckStatus; return d;
    default: break;
  }

  // Matrix
  if (address >= reg::kMatrixBase && address < reg::kMatrixBase + 8 * kMatrixRows) {
    const unsigned offset = address - reg::kMatrixBase;
    d.index = offset / 8;
    d.kind = (offset & 4) ? Kind::MatrixHi : Kind::MatrixLo;
    return d;
  }

  // Live tenant registers
  if (address >= reg::kTenantBase && address < reg::kTenantBase + reg::kTenantStride * p.tenants) {
    const unsigned offset = address - reg::kTenantBase;
    d.tenant = offset / reg::kTenantStride;
    switch (offset % reg::kTenantStride) {
      case reg::kTenantCtrl: d.kind = Kind::TenantCtrl; break;
      case reg::kWeight: d.kind = Kind::Weight; break;
      case reg::kGuarantee: d.kind = Kind::Guarantee; break;
      case reg::kSharedMax: d.kind = Kind::SharedMax; break;
      case reg::kWindowLo: d.kind = Kind::WindowLo; break;
      case reg::kWindowHi: d.kind = Kind::WindowHi; break;
      case reg::kWindowLog2: d.kind = Kind::WindowLog2; break;
      case reg::kCharged: d.kind = Kind::Charged; break;
      case reg::kTenantStatus: d.kind = Kind::TenantStatus; break;
      default: break;
    }
    return d;
  }

  // Configuration banks
  if (address >= reg::kBankBase &&
      address < reg::kBankBase + reg::kBankTenantStride * p.tenants) {
    const unsigned offset = address - reg::kBankBase;
    d.tenant = offset / reg::kBankTenantStride;
    d.bank = (offset / reg::kBankStride) & 1;
    const unsigned inner = offset % reg::kBankStride;
    if (inner == reg::kBudget) {
      d.kind = Kind::Budget;
      return d;
    }
    if (inner >= 2 * reg::kFamilyStride) return d;
    d.family = inner / reg::kFamilyStride;
    const unsigned field = inner % reg::kFamilyStride;
    if (field < reg::kRegion) {
      d.index = field / 4;
      if (d.index < p.banks / 4) d.kind = Kind::Lengths;
      return d;
    }
    switch (field) {
      case reg::kRegion: d.kind = Kind::Region; break;
      case reg::kTableLo: d.kind = Kind::TableLo; break;
      case reg::kTableHi: d.kind = Kind::TableHi; break;
      case reg::kTableLog2: d.kind = Kind::TableLog2; break;
      case reg::kSaltLo: d.kind = Kind::SaltLo; break;
      case reg::kSaltHi: d.kind = Kind::SaltHi; break;
      case reg::kDefault: d.kind = Kind::Default; break;
      default: break;
    }
    return d;
  }

  // Statistics
  if (address >= reg::kStatsBase && address < reg::kStatsBase + reg::kStatsStride * p.tenants) {
    const unsigned offset = address - reg::kStatsBase;
    d.tenant = offset / reg::kStatsStride;
    const unsigned field = offset % reg::kStatsStride;
    if (field < 8 * kStatCount) {
      d.index = field / 8;
      d.kind = (field & 4) ? Kind::StatHi : Kind::StatLo;
    } else if (field == reg::kStatClear) {
      d.kind = Kind::StatClear;
    }
  }
  return d;
}

bool read_only(Kind kind) {
  switch (kind) {
    case Kind::Id:
    case Kind::Status:
    case Kind::ErrTenant:
    case Kind::DrainBusy:
    case Kind::SharedInUse:
    case Kind::CheckStatus:
    case Kind::Charged:
    case Kind::TenantStatus:
    case Kind::StatLo:
    case Kind::StatHi:
      return true;
    default:
      return false;
  }
}

// Register value of a configuration field
bool field_value(const Config& config, const Decoded& d, uint32_t& value) {
  const TenantConfig* tc = d.tenant < config.tenant.size() ? &config.tenant[d.tenant] : nullptr;
  const FamilyConfig* fc = tc ? &tc->bank[d.bank].family[d.family] : nullptr;
  switch (d.kind) {
    case Kind::Ctrl: value = config.enable; return true;
    case Kind::IrqMask: value = config.irq_mask & 0x3F; return true;
    case Kind::UpdateWeight: value = config.update_weight & 0xFF; return true;
    case Kind::MatrixLo: value = static_cast<uint32_t>(config.matrix[d.index]); return true;
    case Kind::MatrixHi: value = static_cast<uint32_t>(config.matrix[d.index] >> 32); return true;
    case Kind::TenantCtrl: value = tc->enable | ((tc->active_bank & 1) << 1); return true;
    case Kind::Weight: value = tc->weight & 0xFF; return true;
    case Kind::Guarantee: value = tc->guarantee & 0x3FF; return true;
    case Kind::SharedMax: value = tc->shared_max & 0x3FF; return true;
    case Kind::WindowLo: value = static_cast<uint32_t>(tc->window_base) & 0xFFFFFFC0u; return true;
    case Kind::WindowHi: value = static_cast<uint32_t>(tc->window_base >> 32) & 0xFF; return true;
    case Kind::WindowLog2: value = tc->window_log2 & 0x3F; return true;
    case Kind::Lengths:
      value = 0;
      for (unsigned s = 0; s < 4; ++s) value |= static_cast<uint32_t>(fc->lengths[4 * d.index + s]) << (8 * s);
      return true;
    case Kind::Region: value = (fc->region_base & 0xFFF) | ((fc->region_log2 & 0xF) << 16); return true;
    case Kind::TableLo: value = static_cast<uint32_t>(fc->table_base) & 0xFFFFFFC0u; return true;
    case Kind::TableHi: value = static_cast<uint32_t>(fc->table_base >> 32) & 0xFF; return true;
    case Kind::TableLog2: value = fc->table_log2 & 0x3F; return true;
    case Kind::SaltLo: value = static_cast<uint32_t>(fc->salt); return true;
    case Kind::SaltHi: value = static_cast<uint32_t>(fc->salt >> 32); return true;
    case Kind::Default:
      value = (static_cast<uint32_t>(fc->default_valid) << 31) | (fc->default_nexthop & 0xFFFFFF);
      return true;
    case Kind::Budget: value = tc->bank[d.bank].budget & 0x3F; return true;
    default: return false;
  }
}

// Stores a write into the configuration field
void store_field(Config& config, const Decoded& d, uint32_t data) {
  TenantConfig* tc = d.tenant < config.tenant.size() ? &config.tenant[d.tenant] : nullptr;
  FamilyConfig* fc = tc ? &tc->bank[d.bank].family[d.family] : nullptr;
  switch (d.kind) {
    case Kind::Ctrl: config.enable = data & 1; break;
    case Kind::IrqMask: config.irq_mask = data & 0x3F; break;
    case Kind::UpdateWeight: config.update_weight = data & 0xFF; break;
    case Kind::MatrixLo:
      config.matrix[d.index] = (config.matrix[d.index] & ~uint64_t{0xFFFFFFFF}) | data;
      break;
    case Kind::MatrixHi:
      config.matrix[d.index] = (config.matrix[d.index] & 0xFFFFFFFF) | (static_cast<uint64_t>(data) << 32);
      break;
    case Kind::TenantCtrl:
      tc->enable = data & 1;
      tc->active_bank = (data >> 1) & 1;
      break;
    case Kind::Weight: tc->weight = data & 0xFF; break;
    case Kind::Guarantee: tc->guarantee = data & 0x3FF; break;
    case Kind::SharedMax: tc->shared_max = data & 0x3FF; break;
    case Kind::WindowLo:
      tc->window_base = (tc->window_base & ~uint64_t{0xFFFFFFFF}) | (data & 0xFFFFFFC0u);
      break;
    case Kind::WindowHi:
      tc->window_base = (tc->window_base & 0xFFFFFFFF) | (static_cast<uint64_t>(data & 0xFF) << 32);
      break;
    case Kind::WindowLog2: tc->window_log2 = data & 0x3F; break;
    case Kind::Lengths:
      for (unsigned s = 0; s < 4; ++s) fc->lengths[4 * d.index + s] = static_cast<uint8_t>(data >> (8 * s));
      break;
    case Kind::Region:
      fc->region_base = data & 0xFFF;
      fc->region_log2 = (data >> 16) & 0xF;
      break;
    case Kind::TableLo:
      fc->table_base = (fc->table_base & ~uint64_t{0xFFFFFFFF}) | (data & 0xFFFFFFC0u);
      break;
    case Kind::TableHi:
      fc->table_base = (fc->table_base & 0xFFFFFFFF) | (static_cast<uint64_t>(data & 0xFF) << 32);
      break;
    case Kind::TableLog2: fc->table_log2 = data & 0x3F; break;
    case Kind::SaltLo: fc->salt = (fc->salt & ~uint64_t{0xFFFFFFFF}) | data; break;
    case Kind::SaltHi: fc->salt = (fc->salt & 0xFFFFFFFF) | (static_cast<uint64_t>(data) << 32); break;
    case Kind::Default:
      fc->default_valid = (data >> 31) & 1;
      fc->default_nexthop = data & 0xFFFFFF;
      break;
    case Kind::Budget: tc->bank[d.bank].budget = data & 0x3F; break;
    default: break;
  }
}

bool is_bank_register(Kind kind) {
  switch (kind) {
    case Kind::Lengths:
    case Kind::Region:
    case Kind::TableLo:
    case Kind::TableHi:
    case Kind::TableLog2:
    case Kind::SaltLo:
    case Kind::SaltHi:
    case Kind::Default:
    case Kind::Budget:
      return true;
    default:
      return false;
  }
}

}  // namespace

bool config_register(const Config& config, uint16_t address, uint32_t& value) {
  return field_value(config, decode(config.p(), address), value);
}

// Programming sequence

std::vector<ApbWrite> bank_writes(const Config& config, unsigned tenant, unsigned bank) {
  const BuildParams& p = config.p();
  std::vector<ApbWrite> writes;
  auto add = [&](uint16_t address) {
    uint32_t value = 0;
    config_register(config, address, value);
    writes.push_back({address, value});
  };
  for (unsigned f = 0; f < 2; ++f) {
    for (unsigned w = 0; w < p.banks / 4; ++w) add(reg::family(tenant, bank, f, static_cast<uint16_t>(reg::kLengths + 4 * w)));
    for (uint16_t offset : {reg::kRegion, reg::kTableLo, reg::kTableHi, reg::kTableLog2,
                            reg::kSaltLo, reg::kSaltHi, reg::kDefault}) {
      add(reg::family(tenant, bank, f, offset));
    }
  }
  add(reg::budget(tenant, bank));
  return writes;
}

std::vector<ApbWrite> program_writes(const Config& config, bool skip_reset_values) {
  const BuildParams& p = config.p();
  const Config reset(config.build);
  std::vector<ApbWrite> writes;
  auto push = [&](const ApbWrite& write) {
    uint32_t reset_value = 0;
    if (skip_reset_values && config_register(reset, write.address, reset_value) &&
        reset_value == write.data) {
      return;
    }
    writes.push_back(write);
  };
  auto add = [&](uint16_t address) {
    uint32_t value = 0;
    config_register(config, address, value);
    push({address, value});
  };

  // Matrix while the engine is still disabled
  for (unsigned row = 0; row < kMatrixRows; ++row) {
    add(reg::matrix_lo(row));
    add(reg::matrix_hi(row));
  }
  add(reg::kIrqMask);
  add(reg::kUpdateWeight);

  // Banks, live registers and windows of disabled tenants
  for (unsigned t = 0; t < p.tenants; ++t) {
    for (unsigned b = 0; b < 2; ++b) {
      for (const ApbWrite& write : bank_writes(config, t, b)) push(write);
    }
    for (uint16_t offset : {reg::kWeight, reg::kSharedMax, reg::kWindowLo, reg::kWindowHi,
                            reg::kWindowLog2}) {
      add(reg::tenant(t, offset));
    }
  }

  // Guarantees only rise from zero here, so their sum must be at most C
  for (unsigned t = 0; t < p.tenants; ++t) add(reg::tenant(t, reg::kGuarantee));

  // ACTIVE_BANK with ENABLE clear, then ENABLE
  for (unsigned t = 0; t < p.tenants; ++t) {
    const TenantConfig& tc = config.tenant[t];
    const uint32_t bank_bit = (tc.active_bank & 1) << 1;
    if (bank_bit) push({reg::tenant(t, reg::kTenantCtrl), bank_bit});
    if (tc.enable) writes.push_back({reg::tenant(t, reg::kTenantCtrl), bank_bit | 1});
  }

  if (config.enable) writes.push_back({reg::kCtrl, 1});
  return writes;
}

// Register file model

RegisterModel::RegisterModel(Build build) : config_(build) {
  const unsigned tenants = params(build).tenants;
  status_.bank_in_use.assign(tenants, {false, false});
  status_.drain_busy.assign(tenants, false);
  status_.commanding.assign(tenants, false);
  status_.charged.assign(tenants, 0);
  status_.statistics.assign(tenants, {});
  captured_high_.assign(tenants, {});
}

bool RegisterModel::mapped(uint16_t address) const {
  return decode(config_.p(), address).kind != Kind::Unmapped;
}

ApbResponse RegisterModel::refuse(const std::string& reason) {
  last_error_ = reason;
  ApbResponse response;
  response.slverr = true;
  return response;
}

bool RegisterModel::bank_write_allowed(unsigned tenant, unsigned bank, std::string& reason) const {
  const TenantConfig& tc = config_.tenant[tenant];
  if (status_.bank_in_use[tenant][bank]) {
    reason = "bank in use";
  } else if (tc.enable && tc.active_bank == bank) {
    reason = "active bank of an enabled tenant";
  } else if (status_.drain_busy[tenant]) {
    reason = "drain busy";
  } else {
    return true;
  }
  return false;
}

ApbResponse RegisterModel::write(uint16_t address, uint32_t data, uint8_t strb) {
  const BuildParams& p = config_.p();
  const Decoded d = decode(p, address);
  if (d.kind == Kind::Unmapped) return refuse("unmapped address");
  if ((strb & 0xF) != 0xF) return refuse("PSTRB not 1111");
  if (read_only(d.kind)) return refuse("read-only register");

  std::string reason;
  switch (d.kind) {
    case Kind::ErrStatus:
      status_.err_status &= ~(data & 0x3F);
      last_error_.clear();
      return {};

    case Kind::StatClear:
      // The HI holding registers keep their values
      if (data & 1) status_.statistics[d.tenant] = {};
      last_error_.clear();
      return {};

    case Kind::MatrixLo:
    case Kind::MatrixHi:
      if (config_.enable) return refuse("matrix write while CTRL.ENABLE is set");
      if (!status_.idle) return refuse("matrix write while not idle");
      break;

    case Kind::TenantCtrl: {
      const TenantConfig& tc = config_.tenant[d.tenant];
      const bool enable = data & 1;
      const unsigned bank = (data >> 1) & 1;
      if (tc.enable && bank != tc.active_bank) return refuse("ACTIVE_BANK change while enabled");
      if (!tc.enable && enable) {
        if (bank != tc.active_bank) return refuse("ACTIVE_BANK change in the enabling write");
        const CheckOutcome outcome =
            enable_checks(config_, d.tenant, bank, status_.drain_busy, status_.commanding);
        if (!outcome.passed()) {
          check_status_ = outcome.status;
          return refuse("ENABLE with failing checks: " + outcome.failures.front());
        }
      }
      break;
    }

    case Kind::Guarantee: {
      const uint32_t value = data & 0x3FF;
      if (value > config_.tenant[d.tenant].guarantee) {
        uint64_t sum = status_.shared_in_use;
        for (unsigned t = 0; t < p.tenants; ++t) {
          const uint32_t guarantee = t == d.tenant ? value : config_.tenant[t].guarantee;
          sum += std::max(guarantee, status_.charged[t]);
        }
        if (sum > p.contexts) return refuse("guarantee raise above C");
      }
      break;
    }

    case Kind::WindowLo:
    case Kind::WindowHi:
    case Kind::WindowLog2:
      if (config_.tenant[d.tenant].enable) return refuse("window write while enabled");
      if (status_.bank_in_use[d.tenant][0] || status_.bank_in_use[d.tenant][1]) {
        return refuse("window write while a bank is in use");
      }
      if (d.tenant < status_.commanding.size() && status_.commanding[d.tenant]) {
        return refuse("window write while an update command is in flight");
      }
      break;

    default:
      if (is_bank_register(d.kind) && !bank_write_allowed(d.tenant, d.bank, reason)) {
        return refuse("bank write: " + reason);
      }
      break;
  }

  store_field(config_, d, data);
  last_error_.clear();
  return {};
}

bool RegisterModel::epoch_switch(unsigned tenant) {
  if (status_.drain_busy.at(tenant)) return false;
  const CheckOutcome outcome = switch_checks(config_, tenant, status_.drain_busy);
  if (!outcome.passed()) {
    check_status_ = outcome.status;
    return false;
  }
  config_.tenant[tenant].active_bank ^= 1;
  status_.drain_busy[tenant] = true;
  return true;
}

ApbResponse RegisterModel::read(uint16_t address) const {
  const BuildParams& p = config_.p();
  const Decoded d = decode(p, address);
  ApbResponse response;
  switch (d.kind) {
    case Kind::Unmapped:
      response.slverr = true;
      break;
    case Kind::Id:
      response.rdata = p.tenants | (p.banks << 8) | ((config_.build == Build::Small ? 1u : 0u) << 16) |
                       (0x10u << 24);
      break;
    case Kind::Status:
      response.rdata = (status_.idle ? 1u : 0u) | (config_.enable ? 2u : 0u);
      break;
    case Kind::ErrStatus: response.rdata = status_.err_status & 0x3F; break;
    case Kind::ErrTenant: response.rdata = status_.err_tenant & 0xF; break;
    case Kind::DrainBusy:
      for (unsigned t = 0; t < p.tenants; ++t) response.rdata |= (status_.drain_busy[t] ? 1u : 0u) << t;
      break;
    case Kind::SharedInUse: response.rdata = status_.shared_in_use & 0x3FF; break;
    case Kind::CheckStatus: response.rdata = check_status_; break;
    case Kind::StatLo: {
      const uint64_t value = status_.statistics[d.tenant][d.index];
      captured_high_[d.tenant][d.index] = static_cast<uint32_t>(value >> 32) & 0xFFFF;
      response.rdata = static_cast<uint32_t>(value);
      break;
    }
    case Kind::StatHi: response.rdata = captured_high_[d.tenant][d.index]; break;
    case Kind::StatClear: response.rdata = 0; break;
    case Kind::Charged: response.rdata = status_.charged[d.tenant] & 0x3FF; break;
    case Kind::TenantStatus:
      response.rdata = (status_.bank_in_use[d.tenant][0] ? 1u : 0u) |
                       (status_.bank_in_use[d.tenant][1] ? 2u : 0u) |
                       (status_.drain_busy[d.tenant] ? 4u : 0u);
      break;
    default:
      field_value(config_, d, response.rdata);
      break;
  }
  return response;
}

}  // namespace swl
