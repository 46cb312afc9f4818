// Save and restore of checker state

#ifndef MFRB_TB_SAVABLE_H
#define MFRB_TB_SAVABLE_H

// Verilator 5 writes --savable code for the queues, wide words and unpacked
// structs of the checker scoreboards but has no operators for them, so the
// build fails. A savable build adds this header to the generated precompiled
// header (--compiler-include) to supply them.

#include <type_traits>

#include "verilated.h"
#include "verilated_save.h"

// Structs and wide words hold plain data only
template <class T, std::enable_if_t<std::is_class_v<T> && std::is_trivially_copyable_v<T>, int> = 0>
VerilatedSerialize& operator<<(VerilatedSerialize& os, const T& value) {
  return os.write(&value, sizeof value);
}

template <class T, std::enable_if_t<std::is_class_v<T> && std::is_trivially_copyable_v<T>, int> = 0>
VerilatedDeserialize& operator>>(VerilatedDeserialize& os, T& value) {
  return os.read(&value, sizeof value);
}

// Queues as their default value, length and elements
template <class T, size_t N>
VerilatedSerialize& operator<<(VerilatedSerialize& os, const VlQueue<T, N>& queue) {
  T fallback = queue.atDefault();
  os << fallback;
  uint32_t size = uint32_t(queue.size());
  os << size;
  for (const T& item : queue) {
    T copy = item;
    os << copy;
  }
  return os;
}

template <class T, size_t N>
VerilatedDeserialize& operator>>(VerilatedDeserialize& os, VlQueue<T, N>& queue) {
  os >> queue.atDefault();
  uint32_t size = 0;
  os >> size;
  queue.clear();
  for (uint32_t i = 0; i < size; i++) {
    T item{};
    os >> item;
    queue.push_back(item);
  }
  return os;
}

#endif
