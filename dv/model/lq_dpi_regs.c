// ============================================================================
// lq_dpi_regs.c : register header values by name for the testbench
// ============================================================================
// The header is read when the simulation starts and its #define lines are
// evaluated on request, so the testbench never holds a second copy of the map.
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LQ_REGS_MAX_DEFINES  8192
#define LQ_REGS_MAX_PARAMS   4
#define LQ_REGS_MAX_DEPTH    32
#define LQ_REGS_NAME_LEN     96
#define LQ_REGS_PARENT_LEVELS 8

typedef struct {
  char  name[LQ_REGS_NAME_LEN];
  int   params;
  char  param[LQ_REGS_MAX_PARAMS][LQ_REGS_NAME_LEN];
  char *body;
} lq_define_t;

typedef struct {
  int                param_count;
  const lq_define_t *define;
  long long          value[LQ_REGS_MAX_PARAMS];
} lq_scope_t;

typedef struct {
  const char       *text;
  const lq_scope_t *scope;
  int               depth;
  int               failed;
} lq_cursor_t;

static lq_define_t lq_defines[LQ_REGS_MAX_DEFINES];
static int         lq_define_count;
static char        lq_loaded_path[1024];
static char        lq_error_text[256];

static void lq_fail(lq_cursor_t *cursor, const char *what, const char *where) {
  if (!cursor->failed)
    snprintf(lq_error_text, sizeof lq_error_text, "%s at '%.40s'", what, where);
  cursor->failed = 1;
}

// ============================================================================
// Header reading
// ============================================================================

static char *lq_read_file(const char *path) {
  FILE *file = fopen(path, "rb");
  if (file == NULL) return NULL;
  fseek(file, 0, SEEK_END);
  long size = ftell(file);
  fseek(file, 0, SEEK_SET);
  char *text = (char *)malloc((size_t)size + 1);
  if (text == NULL) {
    fclose(file);
    return NULL;
  }
  size_t got = fread(text, 1, (size_t)size, file);
  text[got] = '\0';
  fclose(file);
  return text;
}

// Comments become blanks and continuation lines are joined, in place.
static void lq_strip(char *text) {
  char *read = text;
  char *write = text;
  while (*read) {
    if (read[0] == '/' && read[1] == '*') {
      read += 2;
      while (*read && !(read[0] == '*' && read[1] == '/')) {
        if (*read == '\n') *write++ = '\n';
        read++;
      }
      if (*read) read += 2;
      *write++ = ' ';
    } else if (read[0] == '/' && read[1] == '/') {
      while (*read && *read != '\n') read++;
    } else if (read[0] == '\\' && read[1] == '\n') {
      read += 2;
      *write++ = ' ';
    } else {
      *write++ = *read++;
    }
  }
  *write = '\0';
}

static const char *lq_copy_name(const char *text, char *name) {
  int length = 0;
  while ((isalnum((unsigned char)*text) || *text == '_') && length < LQ_REGS_NAME_LEN - 1)
    name[length++] = *text++;
  name[length] = '\0';
  return text;
}

static void lq_add_define(const char *line) {
  if (lq_define_count == LQ_REGS_MAX_DEFINES) return;
  lq_define_t *define = &lq_defines[lq_define_count];
  memset(define, 0, sizeof *define);
  line = lq_copy_name(line, define->name);
  if (define->name[0] == '\0') return;

  // parameter list only when '(' follows the name directly
  if (*line == '(') {
    line++;
    while (*line && *line != ')') {
      while (isspace((unsigned char)*line) || *line == ',') line++;
      if (*line == ')') break;
      if (define->params == LQ_REGS_MAX_PARAMS) return;
      line = lq_copy_name(line, define->param[define->params++]);
      while (isspace((unsigned char)*line)) line++;
      if (*line != ',' && *line != ')') return;
    }
    if (*line == ')') line++;
  }

  while (isspace((unsigned char)*line)) line++;
  size_t length = strlen(line);
  while (length > 0 && isspace((unsigned char)line[length - 1])) length--;
  define->body = (char *)malloc(length + 1);
  memcpy(define->body, line, length);
  define->body[length] = '\0';
  lq_define_count++;
}

static int lq_load_from(const char *path) {
  char *text = lq_read_file(path);
  if (text == NULL) return -1;
  lq_strip(text);
  for (char *line = strtok(text, "\n"); line != NULL; line = strtok(NULL, "\n")) {
    while (isspace((unsigned char)*line)) line++;
    if (*line != '#') continue;
    line++;
    while (isspace((unsigned char)*line)) line++;
    if (strncmp(line, "define", 6) != 0 || !isspace((unsigned char)line[6])) continue;
    line += 6;
    while (isspace((unsigned char)*line)) line++;
    lq_add_define(line);
  }
  free(text);
  snprintf(lq_loaded_path, sizeof lq_loaded_path, "%s", path);
  return lq_define_count;
}

// An empty path searches sw/lq_regs.h upwards from the working folder.
int lq_regs_load(const char *path) {
  for (int index = 0; index < lq_define_count; index++) free(lq_defines[index].body);
  lq_define_count = 0;
  lq_loaded_path[0] = '\0';
  if (path != NULL && path[0] != '\0') return lq_load_from(path);

  char candidate[1024] = "sw/lq_regs.h";
  for (int level = 0; level < LQ_REGS_PARENT_LEVELS; level++) {
    int count = lq_load_from(candidate);
    if (count >= 0) return count;
    char deeper[sizeof candidate + 3] = "../";
    strcat(deeper, candidate);
    memcpy(candidate, deeper, sizeof candidate);
    candidate[sizeof candidate - 1] = '\0';
  }
  snprintf(lq_error_text, sizeof lq_error_text, "sw/lq_regs.h not found above the working folder");
  return -1;
}

const char *lq_regs_path(void) { return lq_loaded_path; }

const char *lq_regs_error(void) { return lq_error_text; }

// ============================================================================
// Expression evaluation
// ============================================================================

static long long lq_expr(lq_cursor_t *cursor);

static void lq_skip(lq_cursor_t *cursor) {
  while (isspace((unsigned char)*cursor->text)) cursor->text++;
}

static int lq_accept(lq_cursor_t *cursor, const char *token) {
  lq_skip(cursor);
  size_t length = strlen(token);
  if (strncmp(cursor->text, token, length) != 0) return 0;
  // keep '<' from matching "<<" and the like
  if (length == 1 && (token[0] == '<' || token[0] == '>' || token[0] == '&' || token[0] == '|') &&
      cursor->text[1] == token[0])
    return 0;
  cursor->text += length;
  return 1;
}

static const lq_define_t *lq_find(const char *name) {
  for (int index = lq_define_count - 1; index >= 0; index--)
    if (strcmp(lq_defines[index].name, name) == 0) return &lq_defines[index];
  return NULL;
}

static int lq_is_type(const char *name) {
  static const char *types[] = {"unsigned", "signed",   "int",      "long",     "short",
                                "char",     "uint8_t",  "uint16_t", "uint32_t", "uint64_t",
                                "int8_t",   "int16_t",  "int32_t",  "int64_t",  "size_t",
                                "uintptr_t", NULL};
  for (int index = 0; types[index] != NULL; index++)
    if (strcmp(types[index], name) == 0) return 1;
  return 0;
}

static long long lq_body(lq_cursor_t *cursor, const lq_define_t *define, const lq_scope_t *scope) {
  if (cursor->depth >= LQ_REGS_MAX_DEPTH) {
    lq_fail(cursor, "macro nesting too deep", define->name);
    return 0;
  }
  if (define->body[0] == '\0') {
    lq_fail(cursor, "macro has no value", define->name);
    return 0;
  }
  lq_cursor_t inner = {define->body, scope, cursor->depth + 1, 0};
  long long value = lq_expr(&inner);
  lq_skip(&inner);
  if (!inner.failed && *inner.text != '\0') lq_fail(&inner, "unexpected text", inner.text);
  if (inner.failed) cursor->failed = 1;
  return value;
}

static long long lq_primary(lq_cursor_t *cursor) {
  lq_skip(cursor);
  const char *start = cursor->text;

  if (isdigit((unsigned char)*start)) {
    char *end;
    long long value = (long long)strtoull(start, &end, 0);
    while (*end == 'u' || *end == 'U' || *end == 'l' || *end == 'L') end++;
    cursor->text = end;
    return value;
  }

  if (lq_accept(cursor, "(")) {
    // a cast is skipped
    lq_skip(cursor);
    char name[LQ_REGS_NAME_LEN];
    const char *after = lq_copy_name(cursor->text, name);
    if (name[0] != '\0' && lq_is_type(name) && lq_find(name) == NULL) {
      cursor->text = after;
      while (!cursor->failed && !lq_accept(cursor, ")")) {
        lq_skip(cursor);
        after = lq_copy_name(cursor->text, name);
        if (name[0] == '\0') lq_fail(cursor, "bad cast", cursor->text);
        cursor->text = after;
      }
      return lq_primary(cursor);
    }
    long long value = lq_expr(cursor);
    if (!lq_accept(cursor, ")")) lq_fail(cursor, "missing ')'", cursor->text);
    return value;
  }

  if (isalpha((unsigned char)*start) || *start == '_') {
    char name[LQ_REGS_NAME_LEN];
    cursor->text = lq_copy_name(start, name);

    // parameter of the macro being expanded
    if (cursor->scope != NULL)
      for (int index = 0; index < cursor->scope->param_count; index++)
        if (strcmp(cursor->scope->define->param[index], name) == 0) return cursor->scope->value[index];

    // constant wrappers such as UINT32_C(x)
    size_t length = strlen(name);
    if (length > 2 && strcmp(name + length - 2, "_C") == 0 && lq_find(name) == NULL) {
      if (!lq_accept(cursor, "(")) lq_fail(cursor, "missing '('", cursor->text);
      long long value = lq_expr(cursor);
      if (!lq_accept(cursor, ")")) lq_fail(cursor, "missing ')'", cursor->text);
      return value;
    }

    const lq_define_t *define = lq_find(name);
    if (define == NULL) {
      lq_fail(cursor, "unknown name", start);
      return 0;
    }
    lq_scope_t scope = {0, define, {0}};
    if (define->params > 0) {
      if (!lq_accept(cursor, "(")) {
        lq_fail(cursor, "macro needs arguments", start);
        return 0;
      }
      while (!cursor->failed && !lq_accept(cursor, ")")) {
        if (scope.param_count > 0 && !lq_accept(cursor, ",")) {
          lq_fail(cursor, "missing ','", cursor->text);
          break;
        }
        long long argument = lq_expr(cursor);
        if (scope.param_count < LQ_REGS_MAX_PARAMS) scope.value[scope.param_count] = argument;
        scope.param_count++;
      }
      if (scope.param_count != define->params) lq_fail(cursor, "wrong argument count", start);
    }
    if (cursor->failed) return 0;
    return lq_body(cursor, define, &scope);
  }

  lq_fail(cursor, "unexpected text", start);
  return 0;
}

static long long lq_unary(lq_cursor_t *cursor) {
  if (lq_accept(cursor, "-")) return -lq_unary(cursor);
  if (lq_accept(cursor, "+")) return lq_unary(cursor);
  if (lq_accept(cursor, "~")) return ~lq_unary(cursor);
  if (lq_accept(cursor, "!")) return !lq_unary(cursor);
  return lq_primary(cursor);
}

static long long lq_product(lq_cursor_t *cursor) {
  long long value = lq_unary(cursor);
  for (;;) {
    if (lq_accept(cursor, "*")) {
      value *= lq_unary(cursor);
    } else if (lq_accept(cursor, "/")) {
      long long divisor = lq_unary(cursor);
      if (divisor == 0) lq_fail(cursor, "divide by zero", cursor->text);
      else value /= divisor;
    } else if (lq_accept(cursor, "%")) {
      long long divisor = lq_unary(cursor);
      if (divisor == 0) lq_fail(cursor, "divide by zero", cursor->text);
      else value %= divisor;
    } else {
      return value;
    }
  }
}

static long long lq_sum(lq_cursor_t *cursor) {
  long long value = lq_product(cursor);
  for (;;) {
    if (lq_accept(cursor, "+")) value += lq_product(cursor);
    else if (lq_accept(cursor, "-")) value -= lq_product(cursor);
    else return value;
  }
}

static long long lq_shift(lq_cursor_t *cursor) {
  long long value = lq_sum(cursor);
  for (;;) {
    if (lq_accept(cursor, "<<")) value = (long long)((unsigned long long)value << lq_sum(cursor));
    else if (lq_accept(cursor, ">>")) value = (long long)((unsigned long long)value >> lq_sum(cursor));
    else return value;
  }
}

static long long lq_expr(lq_cursor_t *cursor) {
  long long value = lq_shift(cursor);
  for (;;) {
    if (lq_accept(cursor, "&")) value &= lq_shift(cursor);
    else if (lq_accept(cursor, "^")) value ^= lq_shift(cursor);
    else if (lq_accept(cursor, "|")) value |= lq_shift(cursor);
    else return value;
  }
}

// Evaluates a C expression over the header's names, for example
// "LQ_REG_PORT_CFG(3) + 4". Returns 1 and the value, or 0 on any fault.
int lq_regs_eval(const char *text, long long *value) {
  lq_cursor_t cursor = {text, NULL, 0, 0};
  lq_error_text[0] = '\0';
  *value = lq_expr(&cursor);
  lq_skip(&cursor);
  if (!cursor.failed && *cursor.text != '\0') lq_fail(&cursor, "unexpected text", cursor.text);
  return !cursor.failed;
}

#ifdef __cplusplus
}
#endif
