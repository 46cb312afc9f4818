// Checkpoint state files

#ifndef MFRB_STATE_H
#define MFRB_STATE_H

#include <array>
#include <cstdint>
#include <cstring>
#include <deque>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <type_traits>
#include <unordered_map>
#include <utility>
#include <vector>

// One file that is either written or read back by the same calls, so that each
// class lists its state once for both directions
class StateFile {
 public:
  StateFile(const std::string& path, bool saving)
      : saving_(saving),
        file_(path, saving ? std::ios::out | std::ios::binary | std::ios::trunc
                           : std::ios::in | std::ios::binary) {}

  bool saving() const { return saving_; }
  bool good() const { return bool(file_); }

  void bytes(void* data, size_t size) {
    if (saving_) {
      file_.write(static_cast<const char*>(data), std::streamsize(size));
    } else {
      file_.read(static_cast<char*>(data), std::streamsize(size));
    }
  }

  // Check a label in the file, so that a file from another build or test stops the restore
  bool mark(std::string text) {
    uint64_t length = text.size();
    bytes(&length, sizeof length);
    if (saving_) {
      bytes(text.data(), text.size());
      return good();
    }
    if (!good() || length != text.size()) return false;
    std::string seen(length, '\0');
    bytes(seen.data(), length);
    return good() && seen == text;
  }

  void close() { file_.close(); }

 private:
  bool saving_;
  std::fstream file_;
};

template <class T, class = void>
struct HasCheckpoint : std::false_type {};
template <class T>
struct HasCheckpoint<T, std::void_t<decltype(std::declval<T&>().checkpoint(std::declval<StateFile&>()))>>
    : std::true_type {};

template <class T>
void transfer(StateFile& file, T& value);

inline void transfer(StateFile& file, std::string& text) {
  uint64_t length = text.size();
  file.bytes(&length, sizeof length);
  if (!file.saving()) text.resize(length);
  file.bytes(text.data(), length);
}

// Write engines and distributions in their standard text form
template <class T>
void transfer_text(StateFile& file, T& value) {
  std::string text;
  if (file.saving()) {
    std::ostringstream out;
    out << value;
    text = out.str();
  }
  transfer(file, text);
  if (!file.saving()) {
    std::istringstream in(text);
    in >> value;
  }
}

template <class U, size_t W, size_t N, size_t M, size_t R, U A, size_t Us, U D, size_t S, U B,
          size_t T, U C, size_t L, U F>
void transfer(StateFile& file, std::mersenne_twister_engine<U, W, N, M, R, A, Us, D, S, B, T, C, L, F>& engine) {
  transfer_text(file, engine);
}

template <class T>
void transfer(StateFile& file, std::normal_distribution<T>& distribution) {
  transfer_text(file, distribution);
}

template <class A, class B>
void transfer(StateFile& file, std::pair<A, B>& pair) {
  transfer(file, pair.first);
  transfer(file, pair.second);
}

template <class T>
uint64_t transfer_size(StateFile& file, const T& container) {
  uint64_t size = container.size();
  file.bytes(&size, sizeof size);
  return size;
}

template <class T>
void transfer(StateFile& file, std::vector<T>& items) {
  uint64_t size = transfer_size(file, items);
  if (!file.saving()) items.resize(size);
  if constexpr (std::is_trivially_copyable_v<T> && !HasCheckpoint<T>::value) {
    file.bytes(items.data(), size * sizeof(T));
  } else {
    for (T& item : items) transfer(file, item);
  }
}

inline void transfer(StateFile& file, std::vector<bool>& items) {
  uint64_t size = transfer_size(file, items);
  if (!file.saving()) items.resize(size);
  for (uint64_t i = 0; i < size; i++) {
    uint8_t bit = items[i];
    file.bytes(&bit, 1);
    items[i] = bit != 0;
  }
}

template <class T>
void transfer(StateFile& file, std::deque<T>& items) {
  uint64_t size = transfer_size(file, items);
  if (!file.saving()) items.resize(size);
  for (T& item : items) transfer(file, item);
}

template <class T, size_t N>
void transfer(StateFile& file, std::array<T, N>& items) {
  if constexpr (std::is_trivially_copyable_v<T> && !HasCheckpoint<T>::value) {
    file.bytes(items.data(), sizeof items);
  } else {
    for (T& item : items) transfer(file, item);
  }
}

template <class K, class V>
void transfer(StateFile& file, std::unordered_map<K, V>& items) {
  uint64_t size = transfer_size(file, items);
  if (file.saving()) {
    for (auto& [key, value] : items) {
      K copy = key;
      transfer(file, copy);
      transfer(file, value);
    }
    return;
  }
  items.clear();
  items.reserve(size);
  for (uint64_t i = 0; i < size; i++) {
    K key{};
    transfer(file, key);
    transfer(file, items[key]);
  }
}

template <class T>
void transfer(StateFile& file, T& value) {
  if constexpr (HasCheckpoint<T>::value) {
    value.checkpoint(file);
  } else {
    static_assert(std::is_trivially_copyable_v<T>, "type needs a checkpoint() member");
    file.bytes(&value, sizeof value);
  }
}

// Several members in one call
template <class... T>
void transfer_all(StateFile& file, T&... values) {
  (transfer(file, values), ...);
}

#endif
