// Stored words of the RAM macro models and copies of the three-copy registers, for upset tests
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "model.h"

class VerilatedContext;

namespace tsk {

class Backdoor {
 public:
  explicit Backdoor(VerilatedContext* context) : context_(context) {}

  // Finds every macro model and three-copy register below the top by its definition name, and
  // throws when a table or count RAM copy has no macro
  void scan();
  bool scanned() const { return scanned_; }

  // The stored word of a table or count RAM word, in the low bits of its macro row. A
  // histogram word's address is 256 m + 64 (r % 4) + bin for the slice's RAM m.
  uint64_t read(const WordPlace& place);
  void write(const WordPlace& place, uint64_t word);
  void flip(const WordPlace& place, uint64_t mask) { write(place, read(place) ^ mask); }
  // The macro rows of a word, as "instance.mem[row]"
  std::string where(const WordPlace& place);

  struct Register {
    std::string path;  // instance path below the top
    int width = 0;
  };
  const std::vector<Register>& registers() const { return registers_; }
  // Index of the three-copy register whose path ends with suffix, -1 when there is none
  int find_register(const std::string& suffix) const;
  bool copy_bit(int reg, int copy, int bit);
  void flip_copy_bit(int reg, int copy, int bit);

  // Every macro instance found, by instance path below the top
  const std::map<std::string, std::string>& macros() const { return macros_; }

 private:
  struct Tile {
    void* mem = nullptr;  // vpiHandle of the macro's mem array
    int depth = 0;
  };
  struct Ram {
    std::vector<Tile> tiles;  // by depth tile
  };
  struct RegisterHandle {
    void* var = nullptr;
    bool unpacked = true;
  };

  void walk(void* scope, int level);
  void select();
  Ram& ram(const WordPlace& place, int& row);
  void* word_handle(const WordPlace& place);
  std::vector<uint32_t> get_words(void* handle);
  void put_words(void* handle, const std::vector<uint32_t>& words);
  uint64_t get(void* handle);
  void put(void* handle, uint64_t value);

  VerilatedContext* context_;
  bool scanned_ = false;
  std::string top_;  // full name of the top instance, with its trailing dot
  std::map<std::string, std::string> macros_;  // path below the top, definition name
  std::map<std::string, void*> mems_;          // path below the top, mem handle
  std::map<std::pair<int, int>, Ram> rams_;    // table and copy, the histogram's by 3 s + m
  std::vector<Register> registers_;
  std::vector<RegisterHandle> register_handles_;
};

}  // namespace tsk
