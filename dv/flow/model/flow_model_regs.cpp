// Flow table model: APB registers
#include <algorithm>

#include "flow_model.h"

namespace swl::flow {

bool FlowModel::all_disabled() const {
  for (const TenantConfig& config : tenant_) {
    if (config.enable) return false;
  }
  return true;
}

// The 48-bit counter at a LO or HI address, with its holding register
std::optional<uint64_t*> FlowModel::counter_at(unsigned address, bool* high) {
  *high = address & 4;
  if (address >= reg::kGlobalStats && address < reg::kGlobalStats + 8 * GlobalStats) {
    return &global_stat_[(address - reg::kGlobalStats) / 8];
  }
  if (address >= reg::kStatBase) {
    unsigned t = (address - reg::kStatBase) / reg::kStatStride;
    unsigned offset = (address - reg::kStatBase) % reg::kStatStride;
    if (t < params_.tenants && offset < 8 * TenantStats) return &tenant_stat_[t][offset / 8];
  }
  return std::nullopt;
}

ApbResult FlowModel::apb_write(unsigned address, uint32_t data, unsigned strobe, bool cmd_idle) {
  ApbResult result;
  result.mask = 0;
  auto refuse = [&]() {
    result.error = true;
    return result;
  };
  if (address & 3) return refuse();
  bool listed = false;
  bool writable = false;

  // Global registers
  switch (address) {
    case reg::kId:
    case reg::kStatus:
    case reg::kErrTenant:
    case reg::kSharedInUse:
    case reg::kEntries:
      listed = true;
      break;
    case reg::kCtrl:
    case reg::kErrStatus:
    case reg::kIrqMask:
    case reg::kSweepInterval:
    case reg::kWeights:
    case reg::kGlobalStatClear:
      listed = writable = true;
      break;
    default:
      break;
  }
  bool high = false;
  if (counter_at(address, &high)) listed = true;

  unsigned tenant = 0;
  unsigned offset = 0;
  bool tenant_reg = false;
  if (address >= reg::kTenantBase && address < reg::kTenantBase + reg::kTenantStride * params_.tenants) {
    tenant = (address - reg::kTenantBase) / reg::kTenantStride;
    offset = (address - reg::kTenantBase) % reg::kTenantStride;
    if (offset <= reg::kCredits) {
      listed = tenant_reg = true;
      writable = offset <= reg::kQuota;
    }
  }
  bool stat_clear = false;
  if (address >= reg::kStatBase && address < reg::kStatBase + reg::kStatStride * params_.tenants &&
      (address - reg::kStatBase) % reg::kStatStride == reg::kStatClear) {
    tenant = (address - reg::kStatBase) / reg::kStatStride;
    listed = writable = stat_clear = true;
  }
  bool matrix = false;
  unsigned way = 0;
  unsigned row = 0;
  if (address >= reg::kMatrixBase && address < reg::kMatrixBase + reg::kMatrixWayStride * kWays) {
    way = (address - reg::kMatrixBase) / reg::kMatrixWayStride;
    row = (address - reg::kMatrixBase) % reg::kMatrixWayStride / 4;
    if (row < kHashRows) listed = writable = matrix = true;
  }

  if (!listed || !writable || strobe != 0xf) return refuse();

  if (matrix) {
    if (!all_disabled() || total_entries() != 0 || !cmd_idle) return refuse();
    ways_.set_row(way, row, data);
    return result;
  }
  if (stat_clear) {
    if (data & 1) tenant_stat_[tenant] = {};
    return result;
  }
  if (tenant_reg) {
    TenantConfig& config = tenant_[tenant];
    switch (offset) {
      case reg::kTenantCtrl:
        config.enable = data & 1;
        break;
      case reg::kEntryLimit:
        config.entry_limit = data & 0xffff;
        break;
      case reg::kAgeLimit:
        config.age_limit = data & 0xf;
        break;
      case reg::kQuota: {
        unsigned guaranteed = data & 0x1ff;
        unsigned sum = 0;
        for (unsigned u = 0; u < params_.tenants; u++) {
          unsigned held = u == tenant ? guaranteed : tenant_[u].guaranteed;
          sum += std::max(held, in_use_[u]);
        }
        if (sum > params_.result_entries) return refuse();
        config.guaranteed = guaranteed;
        config.shared = (data >> 16) & 0x1ff;
        break;
      }
      default:
        break;
    }
    return result;
  }
  switch (address) {
    case reg::kCtrl:
      ctrl_ = data & 1;
      break;
    case reg::kErrStatus:
      err_status_ &= ~(data & 7);
      break;
    case reg::kIrqMask:
      irq_mask_ = data & 7;
      break;
    case reg::kSweepInterval:
      sweep_interval_ = data & 0xffff;
      break;
    case reg::kWeights:
      weights_ = data & 0xffff;
      break;
    case reg::kGlobalStatClear:
      if (data & 1) global_stat_ = {};
      break;
    default:
      break;
  }
  return result;
}

ApbResult FlowModel::apb_read(unsigned address) {
  ApbResult result;
  if (address & 3) {
    result.error = true;
    return result;
  }
  bool high = false;
  if (auto counter = counter_at(address, &high)) {
    uint64_t* value = *counter;
    uint16_t* hold;
    if (address < reg::kStatBase) {
      hold = &global_hold_[(address - reg::kGlobalStats) / 8];
    } else {
      unsigned t = (address - reg::kStatBase) / reg::kStatStride;
      hold = &tenant_hold_[t][(address - reg::kStatBase) % reg::kStatStride / 8];
    }
    if (high) {
      result.data = *hold;
    } else {
      result.data = static_cast<uint32_t>(*value);
      *hold = static_cast<uint16_t>(*value >> 32);
    }
    // Credit stall cycles are not seen at the ports
    if (address >= reg::kStatBase && (address - reg::kStatBase) % reg::kStatStride / 8 == StatCreditStall) {
      result.mask = 0;
    }
    return result;
  }

  if (address >= reg::kTenantBase && address < reg::kTenantBase + reg::kTenantStride * params_.tenants) {
    unsigned t = (address - reg::kTenantBase) / reg::kTenantStride;
    const TenantConfig& config = tenant_[t];
    switch ((address - reg::kTenantBase) % reg::kTenantStride) {
      case reg::kTenantCtrl:
        result.data = config.enable;
        return result;
      case reg::kEntryLimit:
        result.data = config.entry_limit;
        return result;
      case reg::kAgeLimit:
        result.data = config.age_limit;
        return result;
      case reg::kQuota:
        result.data = config.guaranteed | (config.shared << 16);
        return result;
      case reg::kTenantEntries:
        result.data = entries_[t];
        return result;
      case reg::kCredits:
        result.data = credits_[t];
        return result;
      default:
        break;
    }
  }
  if (address >= reg::kMatrixBase && address < reg::kMatrixBase + reg::kMatrixWayStride * kWays) {
    unsigned way = (address - reg::kMatrixBase) / reg::kMatrixWayStride;
    unsigned row = (address - reg::kMatrixBase) % reg::kMatrixWayStride / 4;
    if (row < kHashRows && (address & 3) == 0) {
      result.data = ways_.row(way, row);
      return result;
    }
  }

  unsigned shared = 0;
  for (unsigned t = 0; t < params_.tenants; t++) {
    if (in_use_[t] > tenant_[t].guaranteed) shared += in_use_[t] - tenant_[t].guaranteed;
  }
  switch (address) {
    case reg::kId:
      result.data = params_.tenants | (params_.index_bits << 8) | (params_.build_code << 16) | (1u << 28);
      return result;
    case reg::kCtrl:
      result.data = ctrl_;
      return result;
    case reg::kStatus:
      // A removal can be under way at any read while the sweeper runs, and
      // CMD_IDLE is clear for it, so the model knows that bit only with
      // sweeping off
      result.data = 1 | 2 | (total_entries() == 0 ? 4 : 0);
      if (sweep_enable()) result.mask &= ~2u;
      return result;
    case reg::kErrStatus:
      result.data = err_status_;
      return result;
    case reg::kIrqMask:
      result.data = irq_mask_;
      return result;
    case reg::kErrTenant:
      result.data = err_tenant_;
      return result;
    case reg::kSweepInterval:
      result.data = sweep_interval_;
      return result;
    case reg::kWeights:
      result.data = weights_;
      return result;
    case reg::kSharedInUse:
      result.data = shared;
      return result;
    case reg::kEntries:
      result.data = total_entries();
      return result;
    case reg::kGlobalStatClear:
      return result;
    default:
      break;
  }
  if (address >= reg::kStatBase && (address - reg::kStatBase) % reg::kStatStride == reg::kStatClear &&
      (address - reg::kStatBase) / reg::kStatStride < params_.tenants) {
    return result;
  }
  result.error = true;
  return result;
}

}  // namespace swl::flow
