/* remote_bitbang server for the TAP */

#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <stdio.h>
#include <string.h>
#include <sys/select.h>
#include <sys/socket.h>
#include <unistd.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { RBB_IDLE = 0, RBB_PINS = 1, RBB_READ = 2, RBB_QUIT = 3, RBB_OTHER = 4 };

static int listen_fd = -1;
static int conn_fd = -1;
static unsigned char buffer[4096];
static int buffer_len;
static int buffer_pos;
static int pin_tck;
static int pin_tms;
static int pin_tdi;
static int pin_trst_n = 1;

/* Wait up to timeout_ms for fd to become readable */
static int readable(int fd, int timeout_ms) {
  fd_set set;
  struct timeval tv;
  FD_ZERO(&set);
  FD_SET(fd, &set);
  tv.tv_sec = timeout_ms / 1000;
  tv.tv_usec = (timeout_ms % 1000) * 1000;
  return select(fd + 1, &set, NULL, NULL, &tv) > 0;
}

/* Listen on 127.0.0.1; port 0 picks a free port. Returns the port or -1. */
int blh_rbb_open(int port) {
  struct sockaddr_in addr;
  socklen_t len = sizeof(addr);
  int one = 1;
  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) return -1;
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  memset(&addr, 0, sizeof(addr));
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = htons((unsigned short)port);
  if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0) return -1;
  if (listen(listen_fd, 1) < 0) return -1;
  if (getsockname(listen_fd, (struct sockaddr *)&addr, &len) < 0) return -1;
  return ntohs(addr.sin_port);
}

/* Take one command byte and apply it to the pins. tdo is the pin value now. */
int blh_rbb_step(int tdo, int timeout_ms, int *tck, int *tms, int *tdi, int *trst_n) {
  unsigned char command;
  int status = RBB_OTHER;

  /* Report the held pins on every return, idle ones included */
  *tck = pin_tck;
  *tms = pin_tms;
  *tdi = pin_tdi;
  *trst_n = pin_trst_n;
  if (listen_fd < 0) return RBB_QUIT;

  /* Accept the client */
  if (conn_fd < 0) {
    if (!readable(listen_fd, timeout_ms)) return RBB_IDLE;
    conn_fd = accept(listen_fd, NULL, NULL);
    if (conn_fd < 0) return RBB_IDLE;
  }

  /* Refill the buffer */
  if (buffer_pos >= buffer_len) {
    ssize_t got;
    if (!readable(conn_fd, timeout_ms)) return RBB_IDLE;
    got = read(conn_fd, buffer, sizeof(buffer));
    if (got <= 0) {
      close(conn_fd);
      conn_fd = -1;
      return RBB_QUIT;
    }
    buffer_len = (int)got;
    buffer_pos = 0;
  }
  command = buffer[buffer_pos++];

  if (command >= '0' && command <= '7') {
    int value = command - '0';
    pin_tck = (value >> 2) & 1;
    pin_tms = (value >> 1) & 1;
    pin_tdi = value & 1;
    status = RBB_PINS;
  } else if (command == 'R') {
    char reply = tdo ? '1' : '0';
    if (write(conn_fd, &reply, 1) != 1) return RBB_QUIT;
    status = RBB_READ;
  } else if (command >= 'r' && command <= 'u') {
    /* r, s: TRST released; t, u: TRST asserted */
    pin_trst_n = (command == 'r' || command == 's');
    status = RBB_PINS;
  } else if (command == 'Q') {
    close(conn_fd);
    conn_fd = -1;
    status = RBB_QUIT;
  }
  *tck = pin_tck;
  *tms = pin_tms;
  *tdi = pin_tdi;
  *trst_n = pin_trst_n;
  return status;
}

void blh_rbb_close(void) {
  if (conn_fd >= 0) close(conn_fd);
  if (listen_fd >= 0) close(listen_fd);
  conn_fd = -1;
  listen_fd = -1;
}

#ifdef __cplusplus
}
#endif
