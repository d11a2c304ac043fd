#include "kg_model.h"
#include "kg_regs.h"

namespace kgm {

namespace {

constexpr uint32_t kRingFirst = 0x040;
constexpr uint32_t kRingLast = 0x09F;

int ring_of(uint32_t offset) {
  if (offset < kRingFirst || offset > kRingLast) return -1;
  return static_cast<int>((offset - kRingFirst) / 0x20);
}

}  // namespace

void HostModel::reset() {
  for (Ring& r : ring) r = Ring();
  irq_status = 0;
  irq_enable = 0;
  irq_level = 0;
  irq_level_en = 0;
  soft_reset_busy = false;
  load_busy = false;
  load_error = false;
  load_resp = 0;
}

bool HostModel::refused_early(uint32_t addr, bool write, uint8_t strb, bool soft_reset_holding) {
  unsigned window = (addr >> 12) & 0xF;
  if (addr & 3) return true;
  if (write && strb != 0xF) return true;
  if (window >= 9) return true;
  if (window >= 1 && soft_reset_holding) return true;
  return false;
}

Answer HostModel::read(uint32_t addr) {
  Answer answer;
  if (refused_early(addr, false, 0xF, false) || (addr >> 12) != 0) {
    answer.resp = SLVERR;
    return answer;
  }
  uint32_t offset = addr & 0xFFF;
  switch (offset) {
    case KG_ID:
      answer.data = KG_ID_VALUE;
      return answer;
    case KG_BUILD:
      answer.data = build_.build_word();
      return answer;
    case KG_CTRL:
      return answer;
    case KG_STATUS:
      answer.data = (soft_reset_busy ? KG_STATUS_SOFT_RST_BUSY : 0) | (load_busy ? KG_STATUS_LOAD_BUSY : 0) |
                    (load_error ? KG_STATUS_LOAD_ERROR : 0) | (static_cast<uint32_t>(load_resp) << 4);
      return answer;
    case KG_IRQ_STATUS:
      answer.data = irq_status;
      return answer;
    case KG_IRQ_ENABLE:
      answer.data = irq_enable;
      return answer;
    case KG_CYCLES_LO:
    case KG_CYCLES_HI:
      answer.known = false;
      return answer;
    case KG_RB_TIMEOUTS:
      answer.data = 0;
      return answer;
    case mon::kIrqLevel:
      answer.data = irq_level & 3;
      return answer;
    case mon::kIrqLevelEn:
      answer.data = irq_level_en;
      return answer;
    default:
      break;
  }
  int r = ring_of(offset);
  if (r < 0) {
    answer.resp = SLVERR;
    return answer;
  }
  Ring& state = ring[r];
  switch (offset - KG_RING_BASE(r)) {
    case KG_RING_ADDR:
      answer.data = state.base & ~0x3Fu;
      break;
    case KG_RING_SIZE:
      answer.data = state.size;
      break;
    case KG_RING_WR_INDEX:
      answer.data = state.wr_index;
      break;
    case KG_RING_RD_INDEX:
      answer.data = state.rd_index;
      break;
    case KG_RING_CTRL:
      answer.data = state.enable ? KG_RING_CTRL_ENABLE : 0;
      break;
    case KG_RING_STATUS:
      answer.data = (state.stopped ? KG_RING_STATUS_STOPPED : 0) | (state.full() ? KG_RING_STATUS_FULL : 0) |
                    (static_cast<uint32_t>(state.error) << 2);
      break;
    case KG_RING_DROPS:
      answer.data = r == KG_RING_RESULT ? 0 : state.drops;
      state.drops = 0;
      break;
    default:
      answer.resp = SLVERR;
      break;
  }
  return answer;
}

Answer HostModel::write(uint32_t addr, uint32_t data, uint8_t strb) {
  Answer answer;
  if (refused_early(addr, true, strb, false) || (addr >> 12) != 0) {
    answer.resp = SLVERR;
    return answer;
  }
  uint32_t offset = addr & 0xFFF;
  switch (offset) {
    case KG_CTRL:
      if ((data & KG_CTRL_SOFT_RST) && !soft_reset_busy) soft_reset_busy = true;
      return answer;
    case KG_IRQ_STATUS:
      irq_status &= ~data;
      return answer;
    case KG_IRQ_ENABLE:
      irq_enable = data;
      return answer;
    case mon::kIrqLevelEn:
      irq_level_en = data & 3;
      return answer;
    default:
      break;
  }
  int r = ring_of(offset);
  if (r < 0) {
    answer.resp = SLVERR;
    return answer;
  }
  Ring& state = ring[r];
  switch (offset - KG_RING_BASE(r)) {
    case KG_RING_ADDR:
      state.base = data & ~0x3Fu;
      break;
    case KG_RING_SIZE:
      if ((data & 0x1F) > KG_RING_SIZE_MAX) answer.resp = SLVERR;
      else state.size = data & 0x1F;
      break;
    case KG_RING_RD_INDEX:
      state.rd_index = data;
      break;
    case KG_RING_CTRL:
      state.enable = data & KG_RING_CTRL_ENABLE;
      if (data & KG_RING_CTRL_RESTART) {
        state.stopped = false;
        state.error = 0;
      }
      break;
    default:
      answer.resp = SLVERR;
      break;
  }
  return answer;
}

void HostModel::record_visible(unsigned ring_id) {
  ring[ring_id].wr_index++;
  if (ring_id == KG_RING_RESULT) irq_status |= KG_IRQ_RESULT;
}

void HostModel::record_error(unsigned ring_id, uint8_t resp) {
  ring[ring_id].stopped = true;
  ring[ring_id].error = resp;
  irq_status |= KG_IRQ_RES_RING_ERR << ring_id;
  if (ring_id != KG_RING_RESULT) record_dropped(ring_id);
}

void HostModel::record_dropped(unsigned ring_id) {
  ring[ring_id].drops++;
  if (ring_id == KG_RING_DUMP) irq_status |= KG_IRQ_DUMP_DROP;
  if (ring_id == KG_RING_MEAS) irq_status |= KG_IRQ_MEAS_DROP;
}

}  // namespace kgm
