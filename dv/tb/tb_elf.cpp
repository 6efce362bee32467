#include <elf.h>

#include <cstring>
#include <fstream>
#include <iterator>

#include "tb.h"

bool ElfImage::load(const std::string &path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  std::vector<uint8_t> file((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (file.size() < sizeof(Elf64_Ehdr) || memcmp(file.data(), ELFMAG, SELFMAG) != 0) return false;
  Elf64_Ehdr header;
  memcpy(&header, file.data(), sizeof header);
  if (header.e_ident[EI_CLASS] != ELFCLASS64 || header.e_machine != EM_RISCV) return false;
  entry = header.e_entry;

  for (int i = 0; i < header.e_phnum; i++) {
    Elf64_Phdr segment;
    memcpy(&segment, file.data() + header.e_phoff + i * header.e_phentsize, sizeof segment);
    if (segment.p_type != PT_LOAD) continue;
    if (segment.p_memsz > segment.p_filesz)
      zero_fill.push_back({segment.p_paddr + segment.p_filesz, segment.p_memsz - segment.p_filesz});
    if (segment.p_filesz == 0) continue;
    std::vector<uint8_t> bytes(file.begin() + segment.p_offset, file.begin() + segment.p_offset + segment.p_filesz);
    segments.push_back({segment.p_paddr, bytes});
  }

  std::vector<Elf64_Shdr> sections(header.e_shnum);
  for (int i = 0; i < header.e_shnum; i++)
    memcpy(&sections[i], file.data() + header.e_shoff + i * header.e_shentsize, sizeof(Elf64_Shdr));
  for (const Elf64_Shdr &section : sections) {
    if (section.sh_type != SHT_SYMTAB) continue;
    const Elf64_Shdr &strings = sections[section.sh_link];
    for (size_t offset = 0; offset + sizeof(Elf64_Sym) <= section.sh_size; offset += sizeof(Elf64_Sym)) {
      Elf64_Sym symbol;
      memcpy(&symbol, file.data() + section.sh_offset + offset, sizeof symbol);
      const char *name = reinterpret_cast<const char *>(file.data() + strings.sh_offset + symbol.st_name);
      if (*name) symbols[name] = symbol.st_value;
    }
  }
  return true;
}
