/* Memory routines that gcc may call even without a C library */
#include "fm_test.h"

#define FM_NO_PATTERNS __attribute__((optimize("no-tree-loop-distribute-patterns")))

FM_NO_PATTERNS void *memcpy(void *destination, const void *source, size_t length) {
  unsigned char *d = destination;
  const unsigned char *s = source;
  while (length--) *d++ = *s++;
  return destination;
}

FM_NO_PATTERNS void *memmove(void *destination, const void *source, size_t length) {
  unsigned char *d = destination;
  const unsigned char *s = source;
  if (d < s) {
    while (length--) *d++ = *s++;
  } else {
    while (length--) d[length] = s[length];
  }
  return destination;
}

FM_NO_PATTERNS void *memset(void *destination, int value, size_t length) {
  unsigned char *d = destination;
  while (length--) *d++ = (unsigned char)value;
  return destination;
}

int memcmp(const void *a, const void *b, size_t length) {
  const unsigned char *x = a;
  const unsigned char *y = b;
  for (size_t i = 0; i < length; ++i) {
    if (x[i] != y[i]) return x[i] < y[i] ? -1 : 1;
  }
  return 0;
}
