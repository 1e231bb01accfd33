#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace tmb {

// Up to 160 bits of one array word, bit 0 in word 0
struct Bits {
  static constexpr int kWords = 5;
  std::array<uint32_t, kWords> word{};

  bool get(int bit) const { return (word[bit >> 5] >> (bit & 31)) & 1u; }
  void set(int bit, bool value) {
    uint32_t mask = 1u << (bit & 31);
    if (value) {
      word[bit >> 5] |= mask;
    } else {
      word[bit >> 5] &= ~mask;
    }
  }
  bool any() const {
    for (uint32_t w : word) {
      if (w) return true;
    }
    return false;
  }
  int popcount() const {
    int total = 0;
    for (uint32_t w : word) total += __builtin_popcount(w);
    return total;
  }
  Bits operator^(const Bits& other) const {
    Bits result;
    for (int i = 0; i < kWords; i++) result.word[i] = word[i] ^ other.word[i];
    return result;
  }
  Bits operator|(const Bits& other) const {
    Bits result;
    for (int i = 0; i < kWords; i++) result.word[i] = word[i] | other.word[i];
    return result;
  }
  Bits operator&(const Bits& other) const {
    Bits result;
    for (int i = 0; i < kWords; i++) result.word[i] = word[i] & other.word[i];
    return result;
  }
  Bits operator~() const {
    Bits result;
    for (int i = 0; i < kWords; i++) result.word[i] = ~word[i];
    return result;
  }
  bool operator==(const Bits& other) const { return word == other.word; }
  bool operator!=(const Bits& other) const { return word != other.word; }

  static Bits ones(int width) {
    Bits result;
    for (int bit = 0; bit < width; bit++) result.set(bit, true);
    return result;
  }
  Bits masked(int width) const { return *this & ones(width); }

  std::string hex() const {
    static const char* digits = "0123456789abcdef";
    std::string text;
    for (int i = kWords - 1; i >= 0; i--) {
      for (int nibble = 7; nibble >= 0; nibble--) text += digits[(word[i] >> (4 * nibble)) & 15];
      if (i) text += '_';
    }
    return text;
  }
};

}  // namespace tmb
