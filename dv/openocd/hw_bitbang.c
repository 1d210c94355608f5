// ============================================================================
// hw_bitbang.c  remote_bitbang server for the TAP testbench
// ============================================================================

#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <poll.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <time.h>
#include <unistd.h>

// The simulator may build this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// Limits that end the session however the client behaves
#define HW_BITBANG_ACCEPT_MS   30000
#define HW_BITBANG_IDLE_MS     10000
#define HW_BITBANG_MAX_SECONDS 120
#define HW_BITBANG_MAX_CHARS   20000000L

static int    listen_fd = -1;
static int    client_fd = -1;
static time_t start_time;
static long   chars_seen;

static unsigned char receive_buffer[4096];
static int           receive_count;
static int           receive_next;

static int pin_tck;
static int pin_tms;
static int pin_tdi;
static int pin_trst_n = 1;
static int pin_srst_n = 1;

static void hw_bitbang_close(void) {
  if (client_fd >= 0) close(client_fd);
  if (listen_fd >= 0) close(listen_fd);
  client_fd = -1;
  listen_fd = -1;
}

// Listens on 127.0.0.1 only and waits for one client
int hw_bitbang_open(int port) {
  struct sockaddr_in address;
  struct pollfd      waiting;
  int                reuse = 1;

  start_time = time(NULL);
  listen_fd  = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) return -1;
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &reuse, sizeof(reuse));
  memset(&address, 0, sizeof(address));
  address.sin_family      = AF_INET;
  address.sin_port        = htons((unsigned short)port);
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  if (bind(listen_fd, (struct sockaddr *)&address, sizeof(address)) != 0 ||
      listen(listen_fd, 1) != 0) {
    fprintf(stderr, "bitbang: cannot listen on 127.0.0.1:%d: %s\n", port, strerror(errno));
    hw_bitbang_close();
    return -1;
  }
  fprintf(stderr, "bitbang: listening on 127.0.0.1:%d\n", port);
  fflush(stderr);

  waiting.fd     = listen_fd;
  waiting.events = POLLIN;
  if (poll(&waiting, 1, HW_BITBANG_ACCEPT_MS) != 1) {
    fprintf(stderr, "bitbang: no client within %d ms\n", HW_BITBANG_ACCEPT_MS);
    hw_bitbang_close();
    return -1;
  }
  client_fd = accept(listen_fd, NULL, NULL);
  if (client_fd < 0) {
    hw_bitbang_close();
    return -1;
  }
  fprintf(stderr, "bitbang: client connected\n");
  fflush(stderr);
  return 0;
}

static int next_char(void) {
  struct pollfd waiting;
  ssize_t       count;

  if (receive_next < receive_count) return receive_buffer[receive_next++];
  waiting.fd     = client_fd;
  waiting.events = POLLIN;
  if (poll(&waiting, 1, HW_BITBANG_IDLE_MS) != 1) return -1;
  count = recv(client_fd, receive_buffer, sizeof(receive_buffer), 0);
  if (count <= 0) return -1;
  receive_count = (int)count;
  receive_next  = 1;
  return receive_buffer[0];
}

// Takes commands until the pins change. Returns 1 with new pin values, or
// -1 once the client quits, disconnects, idles or a limit is reached.
int hw_bitbang_step(int tdo, int *tck, int *tms, int *tdi, int *trst_n, int *srst_n) {
  int  command;
  char reply;

  for (;;) {
    if (client_fd < 0) return -1;
    if (chars_seen >= HW_BITBANG_MAX_CHARS ||
        time(NULL) - start_time > HW_BITBANG_MAX_SECONDS) {
      fprintf(stderr, "bitbang: limit reached after %ld commands\n", chars_seen);
      hw_bitbang_close();
      return -1;
    }
    command = next_char();
    if (command < 0) {
      fprintf(stderr, "bitbang: client gone after %ld commands\n", chars_seen);
      hw_bitbang_close();
      return -1;
    }
    chars_seen++;

    if (command >= '0' && command <= '7') {
      pin_tck = ((command - '0') >> 2) & 1;
      pin_tms = ((command - '0') >> 1) & 1;
      pin_tdi = (command - '0') & 1;
      break;
    }
    if (command >= 'r' && command <= 'u') {
      pin_trst_n = ((command - 'r') >> 1) ? 0 : 1;
      pin_srst_n = ((command - 'r') & 1) ? 0 : 1;
      break;
    }
    if (command == 'R') {
      reply = tdo ? '1' : '0';
      if (send(client_fd, &reply, 1, 0) != 1) {
        hw_bitbang_close();
        return -1;
      }
      continue;
    }
    if (command == 'Q') {
      fprintf(stderr, "bitbang: client quit after %ld commands\n", chars_seen);
      hw_bitbang_close();
      return -1;
    }

    // Blink and sleep requests need no action
  }

  *tck    = pin_tck;
  *tms    = pin_tms;
  *tdi    = pin_tdi;
  *trst_n = pin_trst_n;
  *srst_n = pin_srst_n;
  return 1;
}

#ifdef __cplusplus
}
#endif
