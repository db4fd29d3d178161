#include <cstdint>

extern "C" void ref_divide(uint64_t numerator, uint64_t denominator, uint64_t* quotient,
                           uint64_t* remainder) {
  *quotient = numerator / denominator;
  *remainder = numerator % denominator;
}

// Bit-serial CRC over the first bits of data, most significant bit first.
extern "C" uint32_t ref_crc(uint32_t state, uint64_t data, int bits, uint32_t poly, int width) {
  const uint32_t mask = (1u << width) - 1u;
  state &= mask;
  for (int index = 0; index < bits; ++index) {
    const uint32_t in = static_cast<uint32_t>((data >> (63 - index)) & 1u);
    const uint32_t feedback = ((state >> (width - 1)) & 1u) ^ in;
    state = (state << 1) & mask;
    if (feedback) state ^= poly;
  }
  return state;
}
