/* ============================================================================
 * lq_ref_shaper.h : credit shaper of the reference model
 * ============================================================================
 */
#ifndef LQ_REF_SHAPER_H
#define LQ_REF_SHAPER_H

#include <stdint.h>

void shaper_init(int has_cbs);

/* every completed register write of the selection unit */
void shaper_reg_write(uint32_t address, uint32_t data, int64_t now_ps);

/* a frame seen leaving an Ethernet port, FCS included in nbytes; returns 1
 * with the text in text when it left outside its window */
int shaper_frame(int port, int klass, int nbytes, int64_t sfd_ps, int64_t arrival_ps, char *text, int text_size);

/* a departure that never reached the pins (cut off at transmit) */
void shaper_lost(int port, int klass);

#endif /* LQ_REF_SHAPER_H */
