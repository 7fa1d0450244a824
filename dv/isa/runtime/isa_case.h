/* ISA agreement case tables */
#ifndef ISA_CASE_H
#define ISA_CASE_H

#define ISA_MAX_WATCHES 6

struct isa_word {
  unsigned long addr;
  unsigned long value;
};

struct isa_access {
  unsigned long va;
  unsigned kind;
  unsigned priv;
  unsigned virt;
  unsigned long satp;
  unsigned long vsatp;
  unsigned long hgatp;
  unsigned adue;
  unsigned pbmte;
  unsigned vs_adue;
  unsigned vs_pbmte;
  unsigned sum;
  unsigned mxr;
  unsigned vs_sum;
  unsigned vs_mxr;
  unsigned pmp_kind;
  unsigned long pmp_page;
  unsigned long gadget;
  unsigned watch_count;
  unsigned long watches[ISA_MAX_WATCHES];
  unsigned long watch_values[ISA_MAX_WATCHES];
};

extern const struct isa_word isa_image[];
extern const unsigned long isa_image_count;
extern const struct isa_access isa_accesses[];
extern const unsigned long isa_access_count;

#endif
