/* remote_bitbang server for the OpenOCD bench, called from tb_alb_ocd.sv through DPI-C.
 * One client on 127.0.0.1; reads never block, so the simulation keeps its clock running. */
#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

#define RBB_BUF 4096

static int listen_fd = -1;
static int client_fd = -1;
static unsigned char in_buf[RBB_BUF];
static int in_len;
static int in_pos;
static unsigned char out_buf[RBB_BUF];
static int out_len;

static int flush_out(void)
{
    int sent = 0;
    int waits = 0;
    while (sent < out_len) {
        ssize_t n = send(client_fd, out_buf + sent, (size_t)(out_len - sent), MSG_NOSIGNAL);
        if (n < 0) {
            if (errno == EINTR)
                continue;
            if ((errno == EAGAIN || errno == EWOULDBLOCK) && waits++ < 30) {
                struct pollfd pfd = {client_fd, POLLOUT, 0};
                poll(&pfd, 1, 1000);
                continue;
            }
            perror("rbb: send");
            return -1;
        }
        sent += (int)n;
    }
    out_len = 0;
    return 0;
}

/* Listen on 127.0.0.1:port (0 picks a free port); the port is written to port_file if given.
 * Returns the port, or -1. */
int rbb_open(int port, const char *port_file)
{
    struct sockaddr_in addr;
    socklen_t addr_len = sizeof(addr);
    int one = 1;

    listen_fd = socket(AF_INET, SOCK_STREAM, 0);
    if (listen_fd < 0) {
        perror("rbb: socket");
        return -1;
    }
    setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
    memset(&addr, 0, sizeof(addr));
    addr.sin_family = AF_INET;
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    addr.sin_port = htons((unsigned short)port);
    if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0 || listen(listen_fd, 1) < 0) {
        perror("rbb: bind/listen");
        return -1;
    }
    getsockname(listen_fd, (struct sockaddr *)&addr, &addr_len);
    port = ntohs(addr.sin_port);
    if (port_file && port_file[0]) {
        /* write then rename, so a reader never sees a partial number */
        char tmp[1024];
        FILE *f;
        snprintf(tmp, sizeof(tmp), "%s.tmp", port_file);
        f = fopen(tmp, "w");
        if (!f || fprintf(f, "%d\n", port) < 0 || fclose(f) != 0 || rename(tmp, port_file) != 0) {
            perror("rbb: port file");
            return -1;
        }
    }
    printf("rbb: listening on 127.0.0.1:%d\n", port);
    fflush(stdout);
    return port;
}

/* Wait up to timeout_ms for OpenOCD to connect. Returns 0, or -1 on time-out. */
int rbb_accept(int timeout_ms)
{
    struct pollfd pfd = {listen_fd, POLLIN, 0};
    int one = 1;
    if (poll(&pfd, 1, timeout_ms) <= 0) {
        fprintf(stderr, "rbb: no client within %d ms\n", timeout_ms);
        return -1;
    }
    client_fd = accept(listen_fd, NULL, NULL);
    if (client_fd < 0) {
        perror("rbb: accept");
        return -1;
    }
    setsockopt(client_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
    fcntl(client_fd, F_SETFL, fcntl(client_fd, F_GETFL) | O_NONBLOCK);
    close(listen_fd);
    listen_fd = -1;
    in_len = in_pos = out_len = 0;
    printf("rbb: client connected\n");
    fflush(stdout);
    return 0;
}

/* Next command byte, -1 if none has arrived, -2 if the client has gone. TDO replies are sent
 * before the socket is read again, since the client may be waiting for them. */
int rbb_next(void)
{
    ssize_t n;
    if (in_pos < in_len)
        return in_buf[in_pos++];
    if (out_len && flush_out() < 0)
        return -2;
    n = recv(client_fd, in_buf, sizeof(in_buf), 0);
    if (n == 0)
        return -2;
    if (n < 0)
        return (errno == EAGAIN || errno == EWOULDBLOCK || errno == EINTR) ? -1 : -2;
    in_len = (int)n;
    in_pos = 1;
    return in_buf[0];
}

/* Queue the reply to an 'R' command. */
void rbb_reply(int tdo)
{
    if (out_len == RBB_BUF)
        flush_out();
    out_buf[out_len++] = tdo ? '1' : '0';
}

void rbb_close(void)
{
    if (client_fd >= 0) {
        if (out_len)
            flush_out();
        close(client_fd);
    }
    if (listen_fd >= 0)
        close(listen_fd);
    client_fd = listen_fd = -1;
}

#ifdef __cplusplus
}
#endif
