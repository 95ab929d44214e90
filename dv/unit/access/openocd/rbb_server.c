// ============================================================================
// rbb_server.c : remote_bitbang TCP server for the TAP testbench
// ============================================================================

#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <unistd.h>

static int listen_fd = -1;
static int client_fd = -1;
static char out_buffer[256];
static size_t out_count;

// Flushes the TDO answers before any blocking read, because OpenOCD waits
// for them before it sends more.
static int flush_out(void) {
  size_t sent = 0;
  while (sent < out_count) {
    ssize_t n = send(client_fd, out_buffer + sent, out_count - sent, 0);
    if (n < 0) {
      if (errno == EINTR) continue;
      return -1;
    }
    sent += (size_t)n;
  }
  out_count = 0;
  return 0;
}

// Listens on 127.0.0.1 at the given port, 0 for any free one, and writes
// the port taken to port_file. Returns the port, or -1.
int rbb_listen(int port, const char *port_file) {
  struct sockaddr_in address;
  socklen_t length = sizeof(address);
  int one = 1;

  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) return -1;
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  memset(&address, 0, sizeof(address));
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = htons((unsigned short)port);
  if (bind(listen_fd, (struct sockaddr *)&address, sizeof(address)) < 0) return -1;
  if (listen(listen_fd, 1) < 0) return -1;
  if (getsockname(listen_fd, (struct sockaddr *)&address, &length) < 0) return -1;
  port = ntohs(address.sin_port);

  if (port_file != NULL && port_file[0] != '\0') {
    char temporary[1024];
    FILE *file;
    snprintf(temporary, sizeof(temporary), "%s.tmp", port_file);
    file = fopen(temporary, "w");
    if (file == NULL) return -1;
    fprintf(file, "%d\n", port);
    fclose(file);
    if (rename(temporary, port_file) != 0) return -1;
  }
  return port;
}

// Waits for the one client. Returns 0, or -1.
int rbb_accept(void) {
  int one = 1;
  client_fd = accept(listen_fd, NULL, NULL);
  if (client_fd < 0) return -1;
  setsockopt(client_fd, IPPROTO_TCP, 1 /* TCP_NODELAY */, &one, sizeof(one));
  close(listen_fd);
  listen_fd = -1;
  return 0;
}

// Next command character, or -1 when the client has gone.
int rbb_read(void) {
  unsigned char c;
  if (flush_out() < 0) return -1;
  for (;;) {
    ssize_t n = recv(client_fd, &c, 1, 0);
    if (n == 1) return c;
    if (n < 0 && errno == EINTR) continue;
    return -1;
  }
}

void rbb_write(int c) {
  out_buffer[out_count++] = (char)c;
  if (out_count == sizeof(out_buffer)) flush_out();
}

void rbb_close(void) {
  if (client_fd >= 0) {
    flush_out();
    close(client_fd);
  }
  client_fd = -1;
}
