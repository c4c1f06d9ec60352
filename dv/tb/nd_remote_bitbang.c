// remote_bitbang server for tb_openocd, with OpenOCD started as a child process

#ifndef _GNU_SOURCE
#define _GNU_SOURCE
#endif
#include <arpa/inet.h>
#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/socket.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "svdpi.h"

// Verilator builds this file as C++
#ifdef __cplusplus
#define ND_DPI extern "C"
#else
#define ND_DPI
#endif

// time limits in milliseconds
#define RB_CONNECT_MS 20000
#define RB_IDLE_MS 30000
#define RB_TOTAL_MS 55000
#define RB_REAP_MS 10000

static int rb_listen_fd = -1;
static int rb_conn_fd = -1;
static int rb_log_fd = -1;
static pid_t rb_child = -1;

static char rb_in[65536];
static int rb_in_len;
static int rb_in_pos;
static char rb_out[65536];
static int rb_out_len;

// OpenOCD output, echoed line by line and scanned for the script's verdict
static char rb_line[4096];
static int rb_line_len;
static int rb_saw_done;
static int rb_saw_fail;
static int rb_child_status = -1;

static struct timespec rb_start_time;
static long long rb_tck_rises;
static int rb_last_tck;

static long long rb_now_ms(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (long long)now.tv_sec * 1000 + now.tv_nsec / 1000000;
}

static long long rb_elapsed_ms(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (long long)(now.tv_sec - rb_start_time.tv_sec) * 1000 +
         (now.tv_nsec - rb_start_time.tv_nsec) / 1000000;
}

static void rb_take_line(void) {
  rb_line[rb_line_len] = 0;
  printf("openocd: %s\n", rb_line);
  if (strstr(rb_line, "ND FAIL")) rb_saw_fail = 1;
  if (strstr(rb_line, "ND DONE")) rb_saw_done = 1;
  rb_line_len = 0;
}

// Reads whatever OpenOCD has printed so far, without blocking.
static void rb_drain_log(void) {
  char buf[4096];
  if (rb_log_fd < 0) return;
  for (;;) {
    ssize_t n = read(rb_log_fd, buf, sizeof(buf));
    if (n > 0) {
      for (ssize_t i = 0; i < n; i++) {
        if (buf[i] == '\n') {
          rb_take_line();
        } else if (buf[i] != '\r' && rb_line_len < (int)sizeof(rb_line) - 1) {
          rb_line[rb_line_len++] = buf[i];
        }
      }
      continue;
    }
    if (n == 0) {
      if (rb_line_len) rb_take_line();
      close(rb_log_fd);
      rb_log_fd = -1;
    }
    break;
  }
  fflush(stdout);
}

// Reaps the child if it has exited. Returns 1 once it is gone.
static int rb_child_gone(void) {
  int status;
  if (rb_child <= 0) return 1;
  pid_t r = waitpid(rb_child, &status, WNOHANG);
  if (r == rb_child) {
    rb_child_status = status;
    rb_child = -1;
    return 1;
  }
  return 0;
}

// Waits at most limit_ms for the child, then terminates it by its own pid.
static void rb_reap(int limit_ms) {
  long long deadline = rb_now_ms() + limit_ms;
  while (!rb_child_gone() && rb_now_ms() < deadline) {
    rb_drain_log();
    usleep(2000);
  }
  if (!rb_child_gone()) {
    printf("nd_remote_bitbang: openocd did not exit within %d ms, terminating it\n", limit_ms);
    kill(rb_child, SIGTERM);
    deadline = rb_now_ms() + 2000;
    while (!rb_child_gone() && rb_now_ms() < deadline) usleep(2000);
    if (!rb_child_gone()) {
      kill(rb_child, SIGKILL);
      int status;
      waitpid(rb_child, &status, 0);
      rb_child = -1;
    }
  }
  rb_drain_log();
  if (rb_log_fd >= 0) {
    close(rb_log_fd);
    rb_log_fd = -1;
  }
}

static void rb_close_sockets(void) {
  if (rb_conn_fd >= 0) close(rb_conn_fd);
  if (rb_listen_fd >= 0) close(rb_listen_fd);
  rb_conn_fd = -1;
  rb_listen_fd = -1;
}

// Listens on a free loopback port, starts OpenOCD on it and waits for the
// connection. Returns the port, or a negative value on failure.
ND_DPI int nd_rb_start(const char *cfg, const char *script) {
  struct sockaddr_in addr;
  socklen_t addr_len = sizeof(addr);
  int pipe_fd[2];
  char port_cmd[64];

  clock_gettime(CLOCK_MONOTONIC, &rb_start_time);
  signal(SIGPIPE, SIG_IGN);

  rb_listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (rb_listen_fd < 0) return -1;
  memset(&addr, 0, sizeof(addr));
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  if (bind(rb_listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0 || listen(rb_listen_fd, 1) < 0 ||
      getsockname(rb_listen_fd, (struct sockaddr *)&addr, &addr_len) < 0) {
    printf("nd_remote_bitbang: cannot listen on 127.0.0.1: %s\n", strerror(errno));
    rb_close_sockets();
    return -2;
  }
  int port = ntohs(addr.sin_port);
  snprintf(port_cmd, sizeof(port_cmd), "remote_bitbang port %d", port);

  if (pipe(pipe_fd) < 0) {
    rb_close_sockets();
    return -3;
  }
  fflush(stdout);
  rb_child = fork();
  if (rb_child < 0) {
    rb_close_sockets();
    return -4;
  }
  if (rb_child == 0) {
    dup2(pipe_fd[1], 1);
    dup2(pipe_fd[1], 2);
    close(pipe_fd[0]);
    close(pipe_fd[1]);
    close(rb_listen_fd);
    execlp("openocd", "openocd", "-f", cfg, "-c", port_cmd, "-f", script, (char *)NULL);
    fprintf(stderr, "cannot start openocd: %s\n", strerror(errno));
    _exit(127);
  }
  close(pipe_fd[1]);
  rb_log_fd = pipe_fd[0];
  fcntl(rb_log_fd, F_SETFL, O_NONBLOCK);
  printf("nd_remote_bitbang: listening on 127.0.0.1:%d, openocd pid %d\n", port, (int)rb_child);

  // accept, while echoing the child's output and watching for its exit
  long long deadline = rb_now_ms() + RB_CONNECT_MS;
  while (rb_conn_fd < 0) {
    struct pollfd fds[2];
    int nfds = 1;
    fds[0].fd = rb_listen_fd;
    fds[0].events = POLLIN;
    if (rb_log_fd >= 0) {
      fds[1].fd = rb_log_fd;
      fds[1].events = POLLIN;
      nfds = 2;
    }
    poll(fds, nfds, 50);
    rb_drain_log();
    if (fds[0].revents & POLLIN) {
      rb_conn_fd = accept(rb_listen_fd, NULL, NULL);
      break;
    }
    if (rb_child_gone()) {
      printf("nd_remote_bitbang: openocd exited before connecting\n");
      rb_close_sockets();
      rb_reap(0);
      return -5;
    }
    if (rb_now_ms() > deadline) {
      printf("nd_remote_bitbang: no connection within %d ms\n", RB_CONNECT_MS);
      rb_close_sockets();
      rb_reap(0);
      return -6;
    }
  }
  if (rb_conn_fd < 0) {
    rb_close_sockets();
    rb_reap(0);
    return -7;
  }
  close(rb_listen_fd);
  rb_listen_fd = -1;
  int one = 1;
  setsockopt(rb_conn_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
  return port;
}

static int rb_flush(void) {
  int sent = 0;
  while (sent < rb_out_len) {
    ssize_t n = send(rb_conn_fd, rb_out + sent, rb_out_len - sent, 0);
    if (n <= 0) {
      if (n < 0 && errno == EINTR) continue;
      rb_out_len = 0;
      return -1;
    }
    sent += n;
  }
  rb_out_len = 0;
  return 0;
}

// Next command character. -1 when OpenOCD closed the connection, -2 on a
// time-out, -3 on a socket error.
ND_DPI int nd_rb_next(void) {
  if (rb_in_pos < rb_in_len) return (unsigned char)rb_in[rb_in_pos++];
  if (rb_conn_fd < 0) return -1;
  if (rb_out_len && rb_flush() < 0) return -3;

  long long deadline = rb_now_ms() + RB_IDLE_MS;
  for (;;) {
    struct pollfd fds[2];
    int nfds = 1;
    fds[0].fd = rb_conn_fd;
    fds[0].events = POLLIN;
    if (rb_log_fd >= 0) {
      fds[1].fd = rb_log_fd;
      fds[1].events = POLLIN;
      nfds = 2;
    }
    poll(fds, nfds, 100);
    if (nfds == 2 && fds[1].revents) rb_drain_log();
    if (fds[0].revents & (POLLIN | POLLHUP | POLLERR)) {
      ssize_t n = recv(rb_conn_fd, rb_in, sizeof(rb_in), 0);
      if (n > 0) {
        rb_in_len = n;
        rb_in_pos = 1;
        return (unsigned char)rb_in[0];
      }
      if (n < 0 && errno == EINTR) continue;
      return n == 0 ? -1 : -3;
    }
    if (rb_now_ms() > deadline) {
      printf("nd_remote_bitbang: nothing from openocd for %d ms\n", RB_IDLE_MS);
      return -2;
    }
    if (rb_elapsed_ms() > RB_TOTAL_MS) {
      printf("nd_remote_bitbang: run longer than %d ms\n", RB_TOTAL_MS);
      return -2;
    }
  }
}

ND_DPI void nd_rb_tdo(int value) {
  if (rb_out_len == (int)sizeof(rb_out)) rb_flush();
  rb_out[rb_out_len++] = value ? '1' : '0';
}

// Counts TCK rising edges for the throughput figure.
ND_DPI void nd_rb_pins(int tck) {
  if (tck && !rb_last_tck) rb_tck_rises++;
  rb_last_tck = tck;
}

// Closes the connection, waits for OpenOCD and gives the verdict:
// 0 pass, 1 script reported a failure, 2 no completion marker, 3 nonzero exit
// or killed.
ND_DPI int nd_rb_finish(void) {
  if (rb_conn_fd >= 0 && rb_out_len) rb_flush();
  rb_close_sockets();
  rb_reap(RB_REAP_MS);

  long long ms = rb_elapsed_ms();
  printf("nd_remote_bitbang: %lld TCK cycles in %lld ms of wall-clock time (%.1f kHz)\n", rb_tck_rises, ms,
         ms > 0 ? (double)rb_tck_rises / (double)ms : 0.0);
  if (rb_child_status == -1 || !WIFEXITED(rb_child_status)) {
    printf("nd_remote_bitbang: openocd did not exit normally\n");
    return 3;
  }
  int code = WEXITSTATUS(rb_child_status);
  printf("nd_remote_bitbang: openocd exit status %d\n", code);
  fflush(stdout);
  if (rb_saw_fail) return 1;
  if (code != 0) return 3;
  if (!rb_saw_done) return 2;
  return 0;
}

// Ends OpenOCD after a failure on the simulation side.
ND_DPI void nd_rb_abort(void) {
  rb_close_sockets();
  if (rb_child > 0) {
    kill(rb_child, SIGTERM);
    rb_reap(2000);
  }
  fflush(stdout);
}
