// ============================================================================
// lq_dpi_pcap.c : nanosecond pcap writer for egress captures
// ============================================================================
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LQ_PCAP_FILES     64
#define LQ_PCAP_SNAPLEN   65535
#define LQ_PCAP_MAGIC_NS  0xa1b23c4du
#define LQ_PCAP_ETHERNET  1u

typedef struct {
  FILE         *file;
  unsigned int  length;
  unsigned char frame[LQ_PCAP_SNAPLEN];
} lq_pcap_t;

static lq_pcap_t lq_pcap[LQ_PCAP_FILES];

static void lq_put32(FILE *file, uint32_t value) { fwrite(&value, 4, 1, file); }
static void lq_put16(FILE *file, uint16_t value) { fwrite(&value, 2, 1, file); }

// Returns a handle, or -1 when the file cannot be created.
int lq_pcap_open(const char *path) {
  int handle;
  for (handle = 0; handle < LQ_PCAP_FILES; handle++)
    if (lq_pcap[handle].file == NULL) break;
  if (handle == LQ_PCAP_FILES) return -1;
  FILE *file = fopen(path, "wb");
  if (file == NULL) return -1;
  lq_put32(file, LQ_PCAP_MAGIC_NS);
  lq_put16(file, 2);
  lq_put16(file, 4);
  lq_put32(file, 0);
  lq_put32(file, 0);
  lq_put32(file, LQ_PCAP_SNAPLEN);
  lq_put32(file, LQ_PCAP_ETHERNET);
  lq_pcap[handle].file = file;
  lq_pcap[handle].length = 0;
  return handle;
}

void lq_pcap_byte(int handle, unsigned char data) {
  if (handle < 0 || handle >= LQ_PCAP_FILES || lq_pcap[handle].file == NULL) return;
  if (lq_pcap[handle].length < LQ_PCAP_SNAPLEN) lq_pcap[handle].frame[lq_pcap[handle].length++] = data;
}

// Writes the collected bytes as one record stamped at time_ns.
void lq_pcap_commit(int handle, unsigned long long time_ns) {
  if (handle < 0 || handle >= LQ_PCAP_FILES || lq_pcap[handle].file == NULL) return;
  lq_pcap_t *pcap = &lq_pcap[handle];
  lq_put32(pcap->file, (uint32_t)(time_ns / 1000000000ull));
  lq_put32(pcap->file, (uint32_t)(time_ns % 1000000000ull));
  lq_put32(pcap->file, pcap->length);
  lq_put32(pcap->file, pcap->length);
  fwrite(pcap->frame, 1, pcap->length, pcap->file);
  pcap->length = 0;
}

void lq_pcap_close(int handle) {
  if (handle < 0 || handle >= LQ_PCAP_FILES || lq_pcap[handle].file == NULL) return;
  fclose(lq_pcap[handle].file);
  lq_pcap[handle].file = NULL;
}

#ifdef __cplusplus
}
#endif
