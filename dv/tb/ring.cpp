#include "sfec_regs.h"
#include "tb.h"

uint32_t RingDriver::reg(uint32_t offset) { return regs_.read(SFEC_RING_BASE(ring_) + offset); }

void RingDriver::write_reg(uint32_t offset, uint32_t value) { regs_.write(SFEC_RING_BASE(ring_) + offset, value); }

// SET-UP
void RingDriver::setup(uint64_t desc_base, uint64_t cpl_base, int size_log2, int weight) {
  desc_base_ = desc_base;
  cpl_base_ = cpl_base;
  size_log2_ = size_log2;
  write_reg(SFEC_RING_CTRL, SFEC_RING_CTRL_WEIGHT(weight));
  write_reg(SFEC_RING_DESC_BASE_LO, uint32_t(desc_base));
  write_reg(SFEC_RING_DESC_BASE_HI, uint32_t(desc_base >> 32));
  write_reg(SFEC_RING_CPL_BASE_LO, uint32_t(cpl_base));
  write_reg(SFEC_RING_CPL_BASE_HI, uint32_t(cpl_base >> 32));
  write_reg(SFEC_RING_SIZE_LOG2, size_log2);
  write_reg(SFEC_RING_CMD, SFEC_RING_CMD_RESET_IDX);
  if (reg(SFEC_RING_DESC_BASE_LO) != (uint32_t(desc_base) & ~63u) ||
      reg(SFEC_RING_DESC_BASE_HI) != (uint32_t(desc_base >> 32) & 0xFF) ||
      reg(SFEC_RING_CPL_BASE_LO) != (uint32_t(cpl_base) & ~63u) ||
      reg(SFEC_RING_CPL_BASE_HI) != (uint32_t(cpl_base >> 32) & 0xFF) || reg(SFEC_RING_SIZE_LOG2) != uint32_t(size_log2))
    sim_.fail("ring %d base or size registers do not read back", ring_);
  for (uint32_t offset : {SFEC_RING_DESC_PROD, SFEC_RING_DESC_CONS, SFEC_RING_CPL_PROD, SFEC_RING_CPL_CONS})
    if (reg(offset) != 0) sim_.fail("ring %d index at 0x%02x is not zero after CMD[0]", ring_, offset);
  write_reg(SFEC_RING_CTRL, SFEC_RING_CTRL_ENABLE | SFEC_RING_CTRL_WEIGHT(weight));
  restart();
}

void RingDriver::restart() { posted_ = rung_ = completed_ = consumed_ = cpl_writes = 0; }

// POSTING
uint16_t RingDriver::post(const std::array<uint32_t, 16>& desc) {
  if (!room()) sim_.fail("ring %d posted past its size", ring_);
  for (int w = 0; w < 16; w++) mem_.write32(desc_slot(posted_) + 4 * w, desc[w]);
  return posted_++;
}

void RingDriver::doorbell() {
  if (rung_ == posted_) return;
  write_reg(SFEC_RING_DESC_PROD, posted_);
  rung_ = posted_;
}

// COMPLETIONS
std::vector<Completion> RingDriver::service() {
  std::vector<Completion> done;
  uint16_t produced = uint16_t(reg(SFEC_RING_CPL_PROD));
  uint16_t fetched = uint16_t(reg(SFEC_RING_DESC_CONS));
  uint16_t new_count = uint16_t(produced - completed_);
  if (new_count > uint16_t(rung_ - completed_))
    sim_.fail("ring %d CPL_PROD %u runs past the doorbell %u (last seen %u)", ring_, produced, rung_, completed_);
  if (uint16_t(produced - completed_) > uint16_t(cpl_writes - completed_))
    sim_.fail("ring %d CPL_PROD %u moved past the completion records written (%u)", ring_, produced, cpl_writes);
  if (uint16_t(fetched - completed_) > uint16_t(rung_ - completed_))
    sim_.fail("ring %d DESC_CONS %u runs past the doorbell %u", ring_, fetched, rung_);
  if (uint16_t(fetched - consumed_) > size())
    sim_.fail("ring %d fetched descriptor %u while completion slot %u was unconsumed", ring_, fetched - 1u,
              uint16_t(fetched - 1 - size()));
  for (; completed_ != produced; completed_++) {
    Completion c;
    c.index = completed_;
    for (int w = 0; w < 16; w++) c.words[w] = mem_.read32(cpl_slot(completed_) + 4 * w);
    done.push_back(c);
  }
  if (!lazy_consume || sim_.chance(0.5) || uint16_t(posted_ - consumed_) >= size()) consume(uint16_t(completed_ - consumed_));
  return done;
}

void RingDriver::consume(uint16_t count) {
  if (!count) return;
  consumed_ += count;
  write_reg(SFEC_RING_CPL_CONS, consumed_);
}
